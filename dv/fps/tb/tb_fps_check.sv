// Tychy-FPS port checks

// verilator coverage_off
module tb_fps_check #(
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned DATA_W = 128,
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
  input logic                   rready,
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
  input logic                   bready,
  input logic                   s_awready,
  input logic                   s_wready,
  input logic                   s_bvalid,
  input logic                   s_bready,
  input logic [1:0]             s_bresp,
  input logic                   s_arready,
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

endmodule
