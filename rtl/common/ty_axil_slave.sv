// AXI4-Lite register slave

module ty_axil_slave #(
  parameter  int unsigned ADDR_W      = 12,
  parameter  int unsigned DATA_W      = 32,
  localparam int unsigned STRB_W      = DATA_W / 8,
  localparam int unsigned WORD_ADDR_W = ADDR_W - $clog2(STRB_W),
  localparam int unsigned RESP_W      = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // AXI4-Lite slave
  // Registers are word aligned, so the byte address bits are not decoded
  input  logic              i_s_axil_awvalid,
  output logic              o_s_axil_awready,
  // verilator lint_off UNUSEDSIGNAL
  input  logic [ADDR_W-1:0] i_s_axil_awaddr,
  // verilator lint_on UNUSEDSIGNAL
  input  logic              i_s_axil_wvalid,
  output logic              o_s_axil_wready,
  input  logic [DATA_W-1:0] i_s_axil_wdata,
  input  logic [STRB_W-1:0] i_s_axil_wstrb,
  output logic              o_s_axil_bvalid,
  input  logic              i_s_axil_bready,
  output logic [RESP_W-1:0] o_s_axil_bresp,
  input  logic              i_s_axil_arvalid,
  output logic              o_s_axil_arready,
  // verilator lint_off UNUSEDSIGNAL
  input  logic [ADDR_W-1:0] i_s_axil_araddr,
  // verilator lint_on UNUSEDSIGNAL
  output logic              o_s_axil_rvalid,
  input  logic              i_s_axil_rready,
  output logic [DATA_W-1:0] o_s_axil_rdata,
  output logic [RESP_W-1:0] o_s_axil_rresp,

  // Register file, which answers in the cycle of the request
  output logic                   o_wr_req,
  output logic [WORD_ADDR_W-1:0] o_wr_addr,
  output logic [     DATA_W-1:0] o_wr_data,
  output logic [     STRB_W-1:0] o_wr_strb,
  input  logic [     RESP_W-1:0] i_wr_resp,
  output logic                   o_rd_req,
  output logic [WORD_ADDR_W-1:0] o_rd_addr,
  input  logic [     DATA_W-1:0] i_rd_data,
  input  logic [     RESP_W-1:0] i_rd_resp
);

  localparam int unsigned BYTE_ADDR_W = ADDR_W - WORD_ADDR_W;
  localparam logic [RESP_W-1:0] RESP_OKAY = 2'b00;

  // Write channel
  logic                   aw_held_r;
  logic                   w_held_r;
  logic [WORD_ADDR_W-1:0] aw_addr_r;
  logic [     DATA_W-1:0] w_data_r;
  logic [     STRB_W-1:0] w_strb_r;
  logic                   bvalid_r;
  logic [     RESP_W-1:0] bresp_r;
  logic                   aw_fire;
  logic                   w_fire;
  logic                   write_now;

  // Read channel
  logic                   ar_held_r;
  logic [WORD_ADDR_W-1:0] ar_addr_r;
  logic                   rvalid_r;
  logic [     DATA_W-1:0] rdata_r;
  logic [     RESP_W-1:0] rresp_r;
  logic                   ar_fire;
  logic                   read_direct;
  logic                   read_held;
  logic                   read_now;

  // Take AW and W in either order, and hold off a read while a write is open. A read taken
  // beside a write half waits for the write, and only the missing half of that write is
  // taken while it waits.
  assign o_s_axil_awready = i_rst_n && !aw_held_r && !bvalid_r && !rvalid_r &&
                            !(ar_held_r && !w_held_r);
  assign o_s_axil_wready = i_rst_n && !w_held_r && !bvalid_r && !rvalid_r &&
                           !(ar_held_r && !aw_held_r);

  // ARREADY comes from registers alone, because a port-to-port path cannot meet the port
  // budgets. An AR that arrives beside an AW or W is therefore taken and held.
  assign o_s_axil_arready = i_rst_n && !aw_held_r && !w_held_r && !ar_held_r && !bvalid_r &&
                            !rvalid_r;

  assign aw_fire = i_s_axil_awvalid && o_s_axil_awready;
  assign w_fire = i_s_axil_wvalid && o_s_axil_wready;
  assign ar_fire = i_s_axil_arvalid && o_s_axil_arready;
  assign write_now = (aw_held_r || aw_fire) && (w_held_r || w_fire);

  // Present the write once both halves are in
  assign o_wr_req = write_now;
  assign o_wr_addr = aw_held_r ? aw_addr_r : i_s_axil_awaddr[ADDR_W-1:BYTE_ADDR_W];
  assign o_wr_data = w_held_r ? w_data_r : i_s_axil_wdata;
  assign o_wr_strb = w_held_r ? w_strb_r : i_s_axil_wstrb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
    end else begin
      if (write_now) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
        bvalid_r  <= 1'b1;
        bresp_r   <= i_wr_resp;
      end else begin
        if (aw_fire) aw_held_r <= 1'b1;
        if (w_fire) w_held_r <= 1'b1;
        if (i_s_axil_bready) bvalid_r <= 1'b0;
      end
    end
  end

  // Capture each half in every cycle until it is held, so that the handshakes stay off the
  // enables of the wide registers
  always_ff @(posedge i_clk) begin
    if (!aw_held_r) aw_addr_r <= i_s_axil_awaddr[ADDR_W-1:BYTE_ADDR_W];
    if (!w_held_r) begin
      w_data_r <= i_s_axil_wdata;
      w_strb_r <= i_s_axil_wstrb;
    end
  end

  assign o_s_axil_bvalid = bvalid_r && i_rst_n;
  assign o_s_axil_bresp = bresp_r;

  // Read at once without a write, or after the write's B has been taken
  assign read_direct = ar_fire && !aw_fire && !w_fire;
  assign read_held = ar_held_r && !aw_held_r && !w_held_r && !bvalid_r && i_rst_n;
  assign read_now = read_direct || read_held;

  assign o_rd_req = read_now;
  assign o_rd_addr = ar_held_r ? ar_addr_r : i_s_axil_araddr[ADDR_W-1:BYTE_ADDR_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held_r <= 1'b0;
    end else if (ar_fire && !read_direct) begin
      ar_held_r <= 1'b1;
    end else if (read_held) begin
      ar_held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!ar_held_r) ar_addr_r <= i_s_axil_araddr[ADDR_W-1:BYTE_ADDR_W];
  end

  // Register the read answer in the cycle the read goes to the register file
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
    end else if (read_now) begin
      rvalid_r <= 1'b1;
    end else if (i_s_axil_rready) begin
      rvalid_r <= 1'b0;
    end
  end

  // Capture the register file's answer in every cycle without a response, for the same reason.
  // Only the capture of a read's own cycle is shown.
  always_ff @(posedge i_clk) begin
    if (!rvalid_r) begin
      rdata_r <= i_rd_data;
      rresp_r <= i_rd_resp;
    end
  end

  assign o_s_axil_rvalid = rvalid_r && i_rst_n;
  assign o_s_axil_rdata  = rdata_r;
  assign o_s_axil_rresp  = rresp_r;

`ifndef SYNTHESIS
  a_idle_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_s_axil_awready && !o_s_axil_wready && !o_s_axil_arready &&
                 !o_s_axil_bvalid && !o_s_axil_rvalid);
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  ));
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      o_s_axil_rdata
  ) && $stable(
      o_s_axil_rresp
  ));
  a_one_transaction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_s_axil_bvalid && o_s_axil_rvalid));
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_now |-> !aw_held_r && !w_held_r && !aw_fire && !w_fire && !bvalid_r && !rvalid_r);
  a_write_not_during_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_now |-> !read_now && !rvalid_r);
  a_held_read_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_held_r && !aw_held_r && !w_held_r && !bvalid_r |-> read_now);
  a_held_read_no_new_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_held_r && !aw_held_r && !w_held_r |-> !o_s_axil_awready && !o_s_axil_wready);
  a_response_follows_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_now |=> o_s_axil_bvalid && !aw_held_r && !w_held_r);
  a_held_address_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && aw_held_r && !write_now |=> aw_held_r && $stable(
      aw_addr_r
  ));
  a_held_read_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && ar_held_r && !read_held |=> ar_held_r && $stable(
      ar_addr_r
  ));
`endif

endmodule
