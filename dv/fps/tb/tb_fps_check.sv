// Tychy-FPS port checks

// verilator coverage_off
module tb_fps_check #(
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned DATA_W = 128,
  parameter int unsigned LITE_ADDR_W = 12,
  parameter int unsigned LITE_DATA_W = 32
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   arvalid,
  input logic                   arready,
  input logic [ADDR_W-1:0]      araddr,
  input logic [7:0]             arlen,
  input logic [2:0]             arsize,
  input logic [1:0]             arburst,
  input logic                   rvalid,
  input logic                   rready,
  input logic                   rlast,
  input logic                   awvalid,
  input logic                   awready,
  input logic [ADDR_W-1:0]      awaddr,
  input logic [7:0]             awlen,
  input logic [2:0]             awsize,
  input logic [1:0]             awburst,
  input logic                   wvalid,
  input logic                   wready,
  input logic [DATA_W-1:0]      wdata,
  input logic [DATA_W/8-1:0]    wstrb,
  input logic                   wlast,
  input logic                   bvalid,
  input logic                   bready,
  input logic                   s_awvalid,
  input logic                   s_awready,
  input logic [LITE_ADDR_W-1:0] s_awaddr,
  input logic                   s_wvalid,
  input logic                   s_wready,
  input logic [LITE_DATA_W-1:0] s_wdata,
  input logic                   s_bvalid,
  input logic                   s_bready,
  input logic [1:0]             s_bresp,
  input logic                   s_arvalid,
  input logic                   s_arready,
  input logic [LITE_ADDR_W-1:0] s_araddr,
  input logic                   s_rvalid,
  input logic                   s_rready,
  input logic [LITE_DATA_W-1:0] s_rdata,
  input logic [1:0]             s_rresp,
  input logic                   irq
);

  import tb_fps_pkg::*;

  // Checks start once the first reset has been sampled, because the state is random before
  logic armed = 1'b0;

  always @(posedge i_clk) if (!i_rst_n) armed <= 1'b1;

  // Outputs in reset
  a_reset_quiet: assert property (@(posedge i_clk) disable iff (!armed)
    !i_rst_n |-> !(arvalid || rready || awvalid || wvalid || bready || s_awready || s_wready
                   || s_bvalid || s_arready || s_rvalid || irq))
  else violation("reset: a valid, ready or irq output of the block is high in reset");

  // Responses never wait on the block
  a_rready: assert property (@(posedge i_clk) disable iff (!armed)
    i_rst_n |-> rready)
  else violation("memory port: rready low outside reset");

  a_bready: assert property (@(posedge i_clk) disable iff (!armed)
    i_rst_n |-> bready)
  else violation("memory port: bready low outside reset");

  a_known: assert property (@(posedge i_clk) disable iff (!armed)
    i_rst_n |-> !$isunknown({arvalid, rready, awvalid, wvalid, bready, s_awready, s_wready,
                              s_bvalid, s_arready, s_rvalid, irq}))
  else violation("x: a valid, ready or irq output of the block is unknown");

  // Requests held until taken
  a_ar_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arvalid && !arready |=> arvalid && $stable({araddr, arlen, arsize, arburst}))
  else violation("memory port: AR dropped or changed before arready");

  a_aw_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid && !awready |=> awvalid && $stable({awaddr, awlen, awsize, awburst}))
  else violation("memory port: AW dropped or changed before awready");

  a_w_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else violation("memory port: W dropped or changed before wready");

  a_ar_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arvalid |-> !$isunknown({araddr, arlen, arsize, arburst}))
  else violation("x: AR payload unknown");

  a_aw_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid |-> !$isunknown({awaddr, awlen, awsize, awburst}))
  else violation("x: AW payload unknown");

  a_w_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wvalid |-> !$isunknown({wdata, wstrb, wlast}))
  else violation("x: W payload unknown");

  // Responses of the register port held until taken
  a_s_b_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_bvalid && !s_bready |=> s_bvalid && $stable(s_bresp))
  else violation("register port: B dropped or changed before bready");

  a_s_r_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_rvalid && !s_rready |=> s_rvalid && $stable({s_rdata, s_rresp}))
  else violation("register port: R dropped or changed before rready");

  a_s_r_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_rvalid |-> !$isunknown({s_rdata, s_rresp}))
  else violation("x: register read data unknown");


  // Every reset edge, the first one included, and no transfer in reset
  a_reset_quiet_every_edge: assert property (@(posedge i_clk)
    !i_rst_n |-> !(arvalid || rready || awvalid || wvalid || bready || s_awready || s_wready
                   || s_bvalid || s_arready || s_rvalid || irq))
  else violation($sformatf("reset: output high at a reset edge (arvalid %0b rready %0b awvalid %0b wvalid %0b bready %0b s_awready %0b s_wready %0b s_bvalid %0b s_arready %0b s_rvalid %0b irq %0b)",
                           $sampled(arvalid), $sampled(rready), $sampled(awvalid),
                           $sampled(wvalid), $sampled(bready), $sampled(s_awready),
                           $sampled(s_wready), $sampled(s_bvalid), $sampled(s_arready),
                           $sampled(s_rvalid), $sampled(irq)));

  a_reset_no_handshake: assert property (@(posedge i_clk)
    !i_rst_n |-> !((arvalid && arready) || (rvalid && rready) || (awvalid && awready)
                   || (wvalid && wready) || (bvalid && bready) || (s_awvalid && s_awready)
                   || (s_wvalid && s_wready) || (s_bvalid && s_bready)
                   || (s_arvalid && s_arready) || (s_rvalid && s_rready)))
  else violation("reset: a handshake completed in a reset cycle");

  // First cycle after reset
  logic rst_q;

  always @(posedge i_clk) rst_q <= i_rst_n;

  a_first_cycle_taken: assert property (@(posedge i_clk)
    i_rst_n && rst_q === 1'b0 |-> rready && bready && s_arready && (!s_awvalid || s_awready)
                                  && (!s_wvalid || s_wready))
  else violation($sformatf("reset: transfer refused in the first cycle after reset (rready %0b bready %0b s_arready %0b, s_awvalid %0b s_awready %0b, s_wvalid %0b s_wready %0b)",
                           $sampled(rready), $sampled(bready), $sampled(s_arready),
                           $sampled(s_awvalid), $sampled(s_awready), $sampled(s_wvalid),
                           $sampled(s_wready)));

  // Register writes as they complete, and STATUS reads at the cycle they read
  localparam logic [LITE_ADDR_W-1:0] REG_CTRL = LITE_ADDR_W'(12'h004);
  localparam logic [LITE_ADDR_W-1:0] REG_STATUS = LITE_ADDR_W'(12'h008);
  localparam logic [2:0] PHASE_DRAIN = 3'd6;

  logic [LITE_ADDR_W-1:0] lite_aw_addr;
  logic [LITE_DATA_W-1:0] lite_w_data;
  logic                   lite_aw_in;
  logic                   lite_w_in;
  logic                   status_read_due;
  logic                   status_read_late;
  logic                   status_read_open;
  logic                   status_read_waiting;
  longint unsigned        status_read_cycle;
  int unsigned            reads_open;
  int unsigned            writes_open;
  logic                   ar_held;
  logic                   aw_held;
  logic                   quiet;
  longint unsigned        quiet_cycle;

  wire lite_write_open = ((lite_aw_in || lite_w_in) && !(s_bvalid && s_bready))
                         || (s_awvalid && s_awready) || (s_wvalid && s_wready);
  wire [LITE_ADDR_W-1:0] write_addr = s_awvalid && s_awready ? s_awaddr : lite_aw_addr;
  wire [LITE_DATA_W-1:0] write_data = s_wvalid && s_wready ? s_wdata : lite_w_data;
  wire write_completes = (lite_aw_in || (s_awvalid && s_awready))
                         && (lite_w_in || (s_wvalid && s_wready)) && !(lite_aw_in && lite_w_in);
  wire start_written = write_completes && {write_addr[LITE_ADDR_W-1:2], 2'b00} == REG_CTRL
                       && write_data[0];
  wire new_ar = arvalid && !ar_held;
  wire new_aw = awvalid && !aw_held;
  wire response_owed = reads_open != 0 || writes_open != 0 || arvalid || awvalid || wvalid;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      lite_aw_in <= 1'b0;
      lite_w_in <= 1'b0;
      status_read_due <= 1'b0;
      status_read_late <= 1'b0;
      status_read_open <= 1'b0;
      reads_open <= 0;
      writes_open <= 0;
      ar_held <= 1'b0;
      aw_held <= 1'b0;
      quiet <= 1'b0;
    end else begin

      // No new AR or AW once a STATUS read has shown the drain or the end of the job,
      // until the next START
      if (quiet && (new_ar || new_aw)) begin
        violation($sformatf("memory port: new %s after STATUS read in cycle %0d showed the drain or the end of the job",
                            new_ar ? "AR" : "AW", quiet_cycle));
      end
      ar_held <= arvalid && !arready;
      aw_held <= awvalid && !awready;
      reads_open <= reads_open + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      writes_open <= writes_open + int'(awvalid && awready) - int'(bvalid && bready);

      if (s_awvalid && s_awready) begin
        lite_aw_in <= 1'b1;
        lite_aw_addr <= s_awaddr;
      end
      if (s_wvalid && s_wready) begin
        lite_w_in <= 1'b1;
        lite_w_data <= s_wdata;
      end
      if (s_bvalid && s_bready) begin
        lite_aw_in <= 1'b0;
        lite_w_in <= 1'b0;
      end
      if (start_written) quiet <= 1'b0;

      // The STATUS value belongs to the cycle in which the register is read
      status_read_due <= 1'b0;
      if (s_arvalid && s_arready && {s_araddr[LITE_ADDR_W-1:2], 2'b00} == REG_STATUS) begin
        status_read_open <= 1'b1;
        if (lite_write_open) begin
          status_read_late <= 1'b1;
        end else begin
          status_read_waiting <= response_owed;
          status_read_cycle <= cycle;
        end
      end
      if (status_read_late && s_bvalid && s_bready) begin
        status_read_late <= 1'b0;
        status_read_due <= 1'b1;
      end
      if (status_read_due) begin
        status_read_waiting <= response_owed;
        status_read_cycle <= cycle;
      end
      if (s_rvalid && s_rready && status_read_open) begin
        status_read_open <= 1'b0;
        if (s_rresp == 2'b00 && !s_rdata[0] && status_read_waiting) begin
          violation($sformatf("register port: STATUS.BUSY read 0 in cycle %0d with a response outstanding",
                              status_read_cycle));
        end
        if (s_rresp == 2'b00 && (!s_rdata[0] || s_rdata[6:4] == PHASE_DRAIN)
            && !start_written) begin
          quiet <= 1'b1;
          quiet_cycle <= status_read_cycle;
        end
      end
    end
  end

endmodule
