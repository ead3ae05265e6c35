// AXI4-Lite slave properties

// verilator coverage_off
module tb_axil_props #(
  parameter  int unsigned ADDR_W      = 12,
  parameter  int unsigned DATA_W      = 32,
  localparam int unsigned STRB_W      = DATA_W / 8,
  localparam int unsigned WORD_ADDR_W = ADDR_W - $clog2(STRB_W),
  localparam int unsigned RESP_W      = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // Port of the slave, named as in ty_axil_slave
  input logic              i_s_axil_awvalid,
  input logic              o_s_axil_awready,
  input logic [ADDR_W-1:0] i_s_axil_awaddr,
  input logic              i_s_axil_wvalid,
  input logic              o_s_axil_wready,
  input logic [DATA_W-1:0] i_s_axil_wdata,
  input logic [STRB_W-1:0] i_s_axil_wstrb,
  input logic              o_s_axil_bvalid,
  input logic              i_s_axil_bready,
  input logic [RESP_W-1:0] o_s_axil_bresp,
  input logic              i_s_axil_arvalid,
  input logic              o_s_axil_arready,
  input logic [ADDR_W-1:0] i_s_axil_araddr,
  input logic              o_s_axil_rvalid,
  input logic              i_s_axil_rready,
  input logic [DATA_W-1:0] o_s_axil_rdata,
  input logic [RESP_W-1:0] o_s_axil_rresp,

  // Register file side
  input logic                   o_wr_req,
  input logic [WORD_ADDR_W-1:0] o_wr_addr,
  input logic [     DATA_W-1:0] o_wr_data,
  input logic [     STRB_W-1:0] o_wr_strb,
  input logic [     RESP_W-1:0] i_wr_resp,
  input logic                   o_rd_req,
  input logic [WORD_ADDR_W-1:0] o_rd_addr,
  input logic [     DATA_W-1:0] i_rd_data,
  input logic [     RESP_W-1:0] i_rd_resp
);

  localparam int unsigned BYTE_ADDR_W = ADDR_W - WORD_ADDR_W;

  // Handshakes
  logic aw_taken;
  logic w_taken;
  logic ar_taken;
  logic b_taken;
  logic r_taken;
  logic aw_in;
  logic w_in;
  logic ar_in;

  assign aw_taken = i_s_axil_awvalid && o_s_axil_awready;
  assign w_taken  = i_s_axil_wvalid && o_s_axil_wready;
  assign ar_taken = i_s_axil_arvalid && o_s_axil_arready;
  assign b_taken  = o_s_axil_bvalid && i_s_axil_bready;
  assign r_taken  = o_s_axil_rvalid && i_s_axil_rready;

  // A write half is in once taken, until its write goes to the register file
  logic                   aw_held_r;
  logic                   w_held_r;
  logic [WORD_ADDR_W-1:0] aw_addr_r;
  logic [     DATA_W-1:0] w_data_r;
  logic [     STRB_W-1:0] w_strb_r;

  assign aw_in = aw_held_r || aw_taken;
  assign w_in  = w_held_r || w_taken;

  // A read is in once its AR is taken, until it goes to the register file
  logic                   ar_wait_r;
  logic [WORD_ADDR_W-1:0] ar_addr_r;
  logic [WORD_ADDR_W-1:0] ar_in_addr;

  assign ar_in = ar_wait_r || ar_taken;
  assign ar_in_addr = ar_wait_r ? ar_addr_r : i_s_axil_araddr[ADDR_W-1:BYTE_ADDR_W];

  // Responses owed, with the register file's answer
  logic                   b_owed_r;
  logic [     RESP_W-1:0] b_resp_r;
  logic                   r_owed_r;
  logic [     DATA_W-1:0] r_data_r;
  logic [     RESP_W-1:0] r_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      ar_wait_r <= 1'b0;
      b_owed_r  <= 1'b0;
      r_owed_r  <= 1'b0;
    end else begin
      if (o_wr_req) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
      end else begin
        if (aw_taken) aw_held_r <= 1'b1;
        if (w_taken) w_held_r <= 1'b1;
      end
      if (o_wr_req) b_owed_r <= 1'b1;
      else if (b_taken) b_owed_r <= 1'b0;
      if (o_rd_req) ar_wait_r <= 1'b0;
      else if (ar_taken) ar_wait_r <= 1'b1;
      if (o_rd_req) r_owed_r <= 1'b1;
      else if (r_taken) r_owed_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_taken) aw_addr_r <= i_s_axil_awaddr[ADDR_W-1:BYTE_ADDR_W];
    if (w_taken) begin
      w_data_r <= i_s_axil_wdata;
      w_strb_r <= i_s_axil_wstrb;
    end
    if (ar_taken) ar_addr_r <= i_s_axil_araddr[ADDR_W-1:BYTE_ADDR_W];
    if (o_wr_req) b_resp_r <= i_wr_resp;
    if (o_rd_req) begin
      r_data_r <= i_rd_data;
      r_resp_r <= i_rd_resp;
    end
  end

  // Properties in the prover's form

  // Nothing is accepted or answered in reset
  p_reset_idle :
  assert property (@(posedge i_clk) i_rst_n ||
                   !(o_s_axil_awready || o_s_axil_wready || o_s_axil_arready || o_s_axil_bvalid ||
                     o_s_axil_rvalid || o_rd_req));

  // A response holds until it is taken
  p_b_held :
  assert property (@(posedge i_clk) !i_rst_n || !$past(i_rst_n) ||
                   !$past(o_s_axil_bvalid && !i_s_axil_bready) ||
                   (o_s_axil_bvalid && o_s_axil_bresp == $past(o_s_axil_bresp)));
  p_r_held :
  assert property (@(posedge i_clk) !i_rst_n || !$past(i_rst_n) ||
                   !$past(o_s_axil_rvalid && !i_s_axil_rready) ||
                   (o_s_axil_rvalid && o_s_axil_rdata == $past(o_s_axil_rdata) &&
                    o_s_axil_rresp == $past(o_s_axil_rresp)));

  // One request at a time, and exactly one response to each, carrying the register file's answer.
  // An AR may be taken beside the first half of a write, and while it waits only the missing
  // half of that write is taken.
  p_one_at_a_time :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !((aw_taken && aw_held_r) || (w_taken && w_held_r) ||
                     ((aw_taken || w_taken || ar_taken) && (b_owed_r || r_owed_r)) ||
                     (ar_taken && (ar_wait_r || aw_held_r || w_held_r)) ||
                     (aw_taken && ar_wait_r && !w_held_r) || (w_taken && ar_wait_r && !aw_held_r)));
  p_b_known :
  assert property (@(posedge i_clk) !i_rst_n || !o_s_axil_bvalid ||
                   (b_owed_r && o_s_axil_bresp == b_resp_r));
  p_b_due :
  assert property (@(posedge i_clk) !i_rst_n || !b_owed_r || o_s_axil_bvalid);
  p_r_known :
  assert property (@(posedge i_clk) !i_rst_n || !o_s_axil_rvalid ||
                   (r_owed_r && o_s_axil_rdata == r_data_r && o_s_axil_rresp == r_resp_r));
  p_r_due :
  assert property (@(posedge i_clk) !i_rst_n || !r_owed_r || o_s_axil_rvalid);

  // A slave that owes no response takes what it is offered: every request while idle, and the
  // missing half of an open write
  p_idle_ready :
  assert property (@(posedge i_clk) !i_rst_n || b_owed_r || r_owed_r ||
                   ((aw_held_r || o_s_axil_awready || (ar_wait_r && !w_held_r)) &&
                    (w_held_r || o_s_axil_wready || (ar_wait_r && !aw_held_r)) &&
                    (aw_held_r || w_held_r || ar_wait_r || o_s_axil_arready)));

  // A write goes to the register file once, in the cycle its second half is taken, with the
  // address of its AW and the data of its W. A read goes once, in the cycle of its AR if no write
  // half is in, and otherwise in the first cycle after that write's B has been taken.
  p_write_halves :
  assert property (@(posedge i_clk) !i_rst_n || !o_wr_req || (aw_in && w_in));
  p_write_due :
  assert property (@(posedge i_clk) !i_rst_n || !(aw_in && w_in) || o_wr_req);
  p_write_payload :
  assert property (@(posedge i_clk) !i_rst_n || !o_wr_req ||
                   (o_wr_addr == (aw_held_r ? aw_addr_r : i_s_axil_awaddr[ADDR_W-1:BYTE_ADDR_W]) &&
                    o_wr_data == (w_held_r ? w_data_r : i_s_axil_wdata) &&
                    o_wr_strb == (w_held_r ? w_strb_r : i_s_axil_wstrb)));
  p_read_after_write :
  assert property (@(posedge i_clk) !i_rst_n || !o_rd_req ||
                   (ar_in && !aw_in && !w_in && !b_owed_r && !r_owed_r));
  p_read_due :
  assert property (@(posedge i_clk) !i_rst_n || !(ar_in && !aw_in && !w_in && !b_owed_r) ||
                   o_rd_req);
  p_read_addr :
  assert property (@(posedge i_clk) !i_rst_n || !o_rd_req || o_rd_addr == ar_in_addr);

`ifndef FORMAL
  // The same properties as concurrent assertions
  s_reset_idle :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_s_axil_awready || o_s_axil_wready || o_s_axil_arready || o_s_axil_bvalid ||
                   o_s_axil_rvalid || o_rd_req));
  s_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(o_s_axil_bresp));
  s_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_rvalid && !i_s_axil_rready |=>
      o_s_axil_rvalid && $stable(o_s_axil_rdata) && $stable(o_s_axil_rresp));
  s_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_taken || w_taken || ar_taken |->
      !(aw_taken && aw_held_r) && !(w_taken && w_held_r) && !b_owed_r && !r_owed_r &&
      !(ar_taken && (ar_wait_r || aw_held_r || w_held_r)) &&
      !(aw_taken && ar_wait_r && !w_held_r) && !(w_taken && ar_wait_r && !aw_held_r));
  s_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_bvalid |-> b_owed_r && o_s_axil_bresp == b_resp_r);
  s_b_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_owed_r |-> o_s_axil_bvalid);
  s_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_rvalid |-> r_owed_r && o_s_axil_rdata == r_data_r && o_s_axil_rresp == r_resp_r);
  s_r_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_owed_r |-> o_s_axil_rvalid);
  s_idle_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !b_owed_r && !r_owed_r |->
      (aw_held_r || o_s_axil_awready || (ar_wait_r && !w_held_r)) &&
      (w_held_r || o_s_axil_wready || (ar_wait_r && !aw_held_r)) &&
      (aw_held_r || w_held_r || ar_wait_r || o_s_axil_arready));
  s_write_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_req |-> aw_in && w_in);
  s_write_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_in && w_in |-> o_wr_req);
  s_write_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req |->
      o_wr_addr == (aw_held_r ? aw_addr_r : i_s_axil_awaddr[ADDR_W-1:BYTE_ADDR_W]) &&
      o_wr_data == (w_held_r ? w_data_r : i_s_axil_wdata) &&
      o_wr_strb == (w_held_r ? w_strb_r : i_s_axil_wstrb));
  s_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req |-> ar_in && !aw_in && !w_in && !b_owed_r && !r_owed_r);
  s_read_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_in && !aw_in && !w_in && !b_owed_r |-> o_rd_req);
  s_read_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req |-> o_rd_addr == ar_in_addr);
`endif

endmodule
