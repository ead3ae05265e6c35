// Tychy-LHR port checks

// verilator coverage_off
module tb_lhr_check #(
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned DATA_W = 64,
  parameter int unsigned LITE_ADDR_W = 12,
  parameter int unsigned LITE_DATA_W = 32
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   evt_valid,
  input logic                   evt_ready,
  input logic                   awvalid,
  input logic                   awready,
  input logic [ADDR_W-1:0]      awaddr,
  input logic [7:0]             awlen,
  input logic [2:0]             awsize,
  input logic [1:0]             awburst,
  input logic                   wvalid,
  input logic                   wready,
  input logic [DATA_W-1:0]      wdata,
  input logic                   wlast,
  input logic                   bvalid,
  input logic                   bready,
  input logic [1:0]             bresp,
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

  import tb_lhr_pkg::*;

  // Checks start once the first reset has been sampled, because the state is random before
  logic armed = 1'b0;

  always @(posedge i_clk) if (!i_rst_n) armed <= 1'b1;

  // Outputs in reset
  a_reset_quiet: assert property (@(posedge i_clk) disable iff (!armed)
    !i_rst_n |-> !(evt_ready || awvalid || wvalid || bready || s_awready || s_wready || s_bvalid
                   || s_arready || s_rvalid || irq))
  else fail("reset: a valid, ready or irq output of the block is high in reset");

  a_bready: assert property (@(posedge i_clk) disable iff (!armed)
    i_rst_n |-> bready)
  else fail("memory port: bready low outside reset");

  a_known: assert property (@(posedge i_clk) disable iff (!armed)
    i_rst_n |-> !$isunknown({evt_ready, awvalid, wvalid, bready, s_awready, s_wready, s_bvalid,
                              s_arready, s_rvalid, irq}))
  else fail("x: a valid, ready or irq output of the block is unknown");

  // Requests held until taken
  a_aw_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid && !awready |=> awvalid && $stable({awaddr, awlen, awsize, awburst}))
  else fail("memory port: AW dropped or changed before awready");

  a_w_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wlast}))
  else fail("memory port: W dropped or changed before wready");

  a_aw_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid |-> !$isunknown({awaddr, awlen, awsize, awburst}))
  else fail("x: AW payload unknown");

  a_w_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wvalid |-> !$isunknown({wdata, wlast}))
  else fail("x: W payload unknown");

  // Responses of the register port held until taken
  a_s_b_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_bvalid && !s_bready |=> s_bvalid && $stable(s_bresp))
  else fail("register port: B dropped or changed before bready");

  a_s_r_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_rvalid && !s_rready |=> s_rvalid && $stable({s_rdata, s_rresp}))
  else fail("register port: R dropped or changed before rready");

  a_s_r_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_rvalid |-> !$isunknown({s_rdata, s_rresp}))
  else fail("x: register read data unknown");


  // Every reset edge, the first one included, and no transfer in reset
  a_reset_quiet_every_edge: assert property (@(posedge i_clk)
    !i_rst_n |-> !(evt_ready || awvalid || wvalid || bready || s_awready || s_wready || s_bvalid
                   || s_arready || s_rvalid || irq))
  else fail($sformatf("reset: output high at a reset edge (evt_ready %0b awvalid %0b wvalid %0b bready %0b s_awready %0b s_wready %0b s_bvalid %0b s_arready %0b s_rvalid %0b irq %0b)",
                      $sampled(evt_ready), $sampled(awvalid), $sampled(wvalid), $sampled(bready),
                      $sampled(s_awready), $sampled(s_wready), $sampled(s_bvalid),
                      $sampled(s_arready), $sampled(s_rvalid), $sampled(irq)));

  a_reset_no_handshake: assert property (@(posedge i_clk)
    !i_rst_n |-> !((evt_valid && evt_ready) || (awvalid && awready) || (wvalid && wready)
                   || (bvalid && bready) || (s_awvalid && s_awready) || (s_wvalid && s_wready)
                   || (s_bvalid && s_bready) || (s_arvalid && s_arready)
                   || (s_rvalid && s_rready)))
  else fail("reset: a handshake completed in a reset cycle");

  // First cycle after reset
  logic rst_q;

  always @(posedge i_clk) rst_q <= i_rst_n;

  a_first_cycle_taken: assert property (@(posedge i_clk)
    i_rst_n && rst_q === 1'b0 |-> evt_ready && bready && s_arready && (!s_awvalid || s_awready)
                                  && (!s_wvalid || s_wready))
  else fail($sformatf("reset: transfer refused in the first cycle after reset (evt_ready %0b bready %0b s_arready %0b, s_awvalid %0b s_awready %0b, s_wvalid %0b s_wready %0b)",
                      $sampled(evt_ready), $sampled(bready), $sampled(s_arready),
                      $sampled(s_awvalid), $sampled(s_awready), $sampled(s_wvalid),
                      $sampled(s_wready)));

  // Register writes as they complete, and STATUS reads at the cycle they read
  localparam logic [LITE_ADDR_W-1:0] REG_CTRL = LITE_ADDR_W'(12'h004);
  localparam logic [LITE_ADDR_W-1:0] REG_STATUS = LITE_ADDR_W'(12'h008);
  localparam int unsigned HALT_CYCLES = 4;

  logic [LITE_ADDR_W-1:0] lite_aw_addr;
  logic [LITE_DATA_W-1:0] lite_w_data;
  logic                   lite_aw_in;
  logic                   lite_w_in;
  logic                   status_read_due;
  logic                   status_read_late;
  logic                   status_read_open;
  logic                   status_read_seen_busy;
  int unsigned            bursts_open;
  logic                   aw_held;
  logic                   enable_q;
  logic                   stopped;
  logic                   halted;
  longint unsigned        halt_cycle;

  wire lite_write_open = ((lite_aw_in || lite_w_in) && !(s_bvalid && s_bready))
                         || (s_awvalid && s_awready) || (s_wvalid && s_wready);
  wire new_aw = awvalid && !aw_held;
  wire burst_waiting = bursts_open != 0 || awvalid || wvalid;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      lite_aw_in <= 1'b0;
      lite_w_in <= 1'b0;
      status_read_due <= 1'b0;
      status_read_late <= 1'b0;
      status_read_open <= 1'b0;
      bursts_open <= 0;
      aw_held <= 1'b0;
      enable_q <= 1'b0;
      stopped <= 1'b0;
      halted <= 1'b0;
    end else begin

      // No burst after ENABLE is cleared or after the halt of a bus error
      if (new_aw && stopped) fail("memory port: burst presented after the write that cleared ENABLE");
      if (new_aw && halted && cycle > halt_cycle + HALT_CYCLES) begin
        fail($sformatf("memory port: burst presented %0d cycles after the first error response",
                       cycle - halt_cycle));
      end
      if (bvalid && bready && bresp != 2'b00 && !halted) begin
        halted <= 1'b1;
        halt_cycle <= cycle;
      end
      aw_held <= awvalid && !awready;
      bursts_open <= bursts_open + int'(awvalid && awready) - int'(bvalid && bready);

      // Writes of CTRL that the block takes (OKAY) set or clear ENABLE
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
        if (s_bresp == 2'b00 && {lite_aw_addr[LITE_ADDR_W-1:2], 2'b00} == REG_CTRL) begin
          enable_q <= lite_w_data[0];
          if (enable_q && !lite_w_data[0]) stopped <= 1'b1;
          if (!enable_q && lite_w_data[0]) begin
            stopped <= 1'b0;
            halted <= 1'b0;
          end
        end
      end

      // STATUS.BUSY reads 0 only with no burst waiting for its response
      status_read_due <= 1'b0;
      if (s_arvalid && s_arready && {s_araddr[LITE_ADDR_W-1:2], 2'b00} == REG_STATUS) begin
        status_read_open <= 1'b1;
        if (lite_write_open) status_read_late <= 1'b1;
        else status_read_seen_busy <= burst_waiting;
      end
      if (status_read_late && s_bvalid && s_bready) begin
        status_read_late <= 1'b0;
        status_read_due <= 1'b1;
      end
      if (status_read_due) status_read_seen_busy <= burst_waiting;
      if (s_rvalid && s_rready && status_read_open) begin
        status_read_open <= 1'b0;
        if (s_rresp == 2'b00 && !s_rdata[0] && status_read_seen_busy) begin
          fail("register port: STATUS.BUSY read 0 while a burst waited for its response");
        end
      end
    end
  end

endmodule
