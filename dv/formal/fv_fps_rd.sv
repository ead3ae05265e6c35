// Tychy-FPS input reader harness

module fv_fps_rd
  import ty_fps_pkg::*;
#(
  parameter int unsigned CNT_W = 21
) (
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_start,
  input logic                  i_stop,
  input logic [AXI_ADDR_W-1:0] i_addr,
  input logic [   INDEX_W-1:0] i_count,
  input logic                  i_stride16,
  input logic                  i_arready,
  input logic                  i_rvalid,
  input logic [AXI_DATA_W-1:0] i_rdata,
  input logic [           1:0] i_rresp,
  input logic                  i_pair_ready,
  input logic                  i_pick
);

  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);

  logic                  idle;
  logic                  error;
  logic                  beat;
  logic                  arvalid;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  rready;
  logic                  rlast;
  logic                  pair_valid;
  pair_t                 pair;

  // Unit under proof
  ty_fps_rd u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (i_start),
    .i_stop         (i_stop),
    .i_addr         (i_addr),
    .i_count        (i_count),
    .i_stride16     (i_stride16),
    .o_idle         (idle),
    .o_error        (error),
    .o_beat         (beat),
    .o_m_axi_arvalid(arvalid),
    .i_m_axi_arready(i_arready),
    .o_m_axi_arid   (arid),
    .o_m_axi_araddr (araddr),
    .o_m_axi_arlen  (arlen),
    .o_m_axi_arsize (arsize),
    .o_m_axi_arburst(arburst),
    .i_m_axi_rvalid (i_rvalid),
    .o_m_axi_rready (rready),
    .i_m_axi_rid    (AXI_RD_ID),
    .i_m_axi_rdata  (i_rdata),
    .i_m_axi_rresp  (i_rresp),
    .i_m_axi_rlast  (rlast),
    .o_pair_valid   (pair_valid),
    .i_pair_ready   (i_pair_ready),
    .o_pair         (pair)
  );

  // Properties, shared with the top-level testbench
  fv_fps_rd_props #(
    .CNT_W(CNT_W)
  ) u_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (i_start),
    .i_stop         (i_stop),
    .i_addr         (i_addr),
    .i_count        (i_count),
    .i_stride16     (i_stride16),
    .o_idle         (idle),
    .o_m_axi_arvalid(arvalid),
    .i_m_axi_arready(i_arready),
    .o_m_axi_arid   (arid),
    .o_m_axi_araddr (araddr),
    .o_m_axi_arlen  (arlen),
    .o_m_axi_arsize (arsize),
    .o_m_axi_arburst(arburst),
    .i_m_axi_rvalid (i_rvalid),
    .o_m_axi_rready (rready),
    .i_m_axi_rdata  (i_rdata),
    .i_m_axi_rresp  (i_rresp),
    .i_m_axi_rlast  (rlast),
    .o_pair_valid   (pair_valid),
    .i_pair_ready   (i_pair_ready),
    .o_pair         (pair),
    .i_pick         (i_pick)
  );

  // Memory sets RLAST on the last beat of the burst at the head
  assign rlast = (u_props.r_beat_r == u_props.len_r[u_props.r_ptr_r]);

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  logic error_r;
  logic stop_r;
  logic idle_r;

  always_ff @(posedge i_clk) begin
    error_r <= i_rst_n && error;
    stop_r  <= i_rst_n && i_stop;
    idle_r  <= idle;
  end

  // Control starts a checked job only while the reader is idle, stops in the cycle after an error
  // and holds stop while the reader is busy. Memory answers only bursts it has taken.
  always_comb begin
    if (!past_valid) assume (!i_rst_n);
    if (!i_rst_n) assume (!i_start && !i_stop && !i_rvalid);
    if (i_start) begin
      assume (idle && !i_stop && i_count != '0 && i_addr[BEAT_SHIFT-1:0] == '0);
    end
    if (past_valid && i_rst_n && !i_start && (error_r || (stop_r && !idle_r))) assume (i_stop);
    if (i_rvalid) assume (u_props.open_r != '0);
  end

`ifdef COVER
  // Reach the tracked beat as a pair, the last pair of a job, and a burst to a 4 KiB boundary
  always_comb begin
    if (i_rst_n) begin
      cover (pair_valid && u_props.track_r && u_props.taken_r == u_props.track_pos_r);
      cover (pair_valid && i_pair_ready && pair.last && u_props.counted);
      cover (arvalid && araddr[11:4] + 8'(arlen) == 8'hFF);
    end
  end
`endif

endmodule
