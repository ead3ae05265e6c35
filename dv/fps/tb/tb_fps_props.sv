// Tychy-FPS reader and writer properties at the top level

// verilator coverage_off
module tb_fps_props
  import ty_fps_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Control, named as in ty_fps_top
  input job_t job,
  input logic start,
  input logic stop,
  input logic rd_start,
  input logic rd_idle,
  input logic wr_idle,

  // Streams between the units
  input logic  pair_valid,
  input logic  pair_ready,
  input pair_t pair,
  input logic  vrec_valid,
  input logic  vrec_ready,
  input rec_t  vrec,
  input logic  srec_valid,
  input logic  srec_ready,
  input rec_t  srec,

  // Memory master
  input logic                  o_m_axi_arvalid,
  input logic                  i_m_axi_arready,
  input logic [  AXI_ID_W-1:0] o_m_axi_arid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_araddr,
  input logic [ AXI_LEN_W-1:0] o_m_axi_arlen,
  input logic [           2:0] o_m_axi_arsize,
  input logic [           1:0] o_m_axi_arburst,
  input logic                  i_m_axi_rvalid,
  input logic                  o_m_axi_rready,
  input logic [AXI_DATA_W-1:0] i_m_axi_rdata,
  input logic [           1:0] i_m_axi_rresp,
  input logic                  i_m_axi_rlast,
  input logic                  o_m_axi_awvalid,
  input logic                  i_m_axi_awready,
  input logic [  AXI_ID_W-1:0] o_m_axi_awid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
  input logic [ AXI_LEN_W-1:0] o_m_axi_awlen,
  input logic [           2:0] o_m_axi_awsize,
  input logic [           1:0] o_m_axi_awburst,
  input logic                  o_m_axi_wvalid,
  input logic                  i_m_axi_wready,
  input logic [AXI_DATA_W-1:0] o_m_axi_wdata,
  input logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
  input logic                  o_m_axi_wlast,
  input logic                  i_m_axi_bvalid,
  input logic                  o_m_axi_bready,
  input logic [           1:0] i_m_axi_bresp
);

  // Pick the tracked beat and record from a free-running LFSR, so the testbench's own random
  // sequence is left alone
  localparam logic [15:0] TAPS = 16'hB400;

  logic [15:0] lfsr_r;
  logic        pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lfsr_r <= 16'hACE1;
    else lfsr_r <= {1'b0, lfsr_r[15:1]} ^ (lfsr_r[0] ? TAPS : '0);
  end

  assign pick = lfsr_r[1:0] == 2'b00;

  // Input reader
  fv_fps_rd_props u_rd_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (rd_start),
    .i_stop         (stop),
    .i_addr         (job.in_addr),
    .i_count        (job.count[INDEX_W-1:0]),
    .i_stride16     (job.stride[4]),
    .o_idle         (rd_idle),
    .o_m_axi_arvalid(o_m_axi_arvalid),
    .i_m_axi_arready(i_m_axi_arready),
    .o_m_axi_arid   (o_m_axi_arid),
    .o_m_axi_araddr (o_m_axi_araddr),
    .o_m_axi_arlen  (o_m_axi_arlen),
    .o_m_axi_arsize (o_m_axi_arsize),
    .o_m_axi_arburst(o_m_axi_arburst),
    .i_m_axi_rvalid (i_m_axi_rvalid),
    .o_m_axi_rready (o_m_axi_rready),
    .i_m_axi_rdata  (i_m_axi_rdata),
    .i_m_axi_rresp  (i_m_axi_rresp),
    .i_m_axi_rlast  (i_m_axi_rlast),
    .o_pair_valid   (pair_valid),
    .i_pair_ready   (pair_ready),
    .o_pair         (pair),
    .i_pick         (pick)
  );

  // Record writer
  fv_fps_wr_props u_wr_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_stop         (stop),
    .i_vox_addr     (job.vox_addr),
    .i_smp_addr     (job.smp_addr),
    .i_start        (start),
    .i_vrec_valid   (vrec_valid),
    .o_vrec_ready   (vrec_ready),
    .i_vrec         (vrec),
    .i_srec_valid   (srec_valid),
    .o_srec_ready   (srec_ready),
    .i_srec         (srec),
    .o_idle         (wr_idle),
    .o_m_axi_awvalid(o_m_axi_awvalid),
    .i_m_axi_awready(i_m_axi_awready),
    .o_m_axi_awid   (o_m_axi_awid),
    .o_m_axi_awaddr (o_m_axi_awaddr),
    .o_m_axi_awlen  (o_m_axi_awlen),
    .o_m_axi_awsize (o_m_axi_awsize),
    .o_m_axi_awburst(o_m_axi_awburst),
    .o_m_axi_wvalid (o_m_axi_wvalid),
    .i_m_axi_wready (i_m_axi_wready),
    .o_m_axi_wdata  (o_m_axi_wdata),
    .o_m_axi_wstrb  (o_m_axi_wstrb),
    .o_m_axi_wlast  (o_m_axi_wlast),
    .i_m_axi_bvalid (i_m_axi_bvalid),
    .o_m_axi_bready (o_m_axi_bready),
    .i_m_axi_bresp  (i_m_axi_bresp),
    .i_pick         (pick)
  );

endmodule

// Attach the properties to the block under test, and those of the hash table to both choice
// tables. The table sweep over every bucket is left to the harness, because it costs 4,096
// compares a cycle.
bind ty_fps_top tb_fps_props u_props (.*);

bind ty_fps_vox_table fv_fps_table_props #(
  .BUFFER_DEPTH(BUFFER_DEPTH),
  .SWEEP       (1'b0)
) u_table_props (
  .*
);
