// Tychy-FPS record writer harness

module fv_fps_wr
  import ty_fps_pkg::*;
#(
  parameter int unsigned CNT_W  = 12,
  parameter int unsigned BOUND  = 40,
  parameter int unsigned B_WAIT = 4
) (
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_stop,
  input logic [AXI_ADDR_W-1:0] i_vox_addr,
  input logic [AXI_ADDR_W-1:0] i_smp_addr,
  input logic                  i_start,
  input logic                  i_vrec_valid,
  input rec_t                  i_vrec,
  input logic                  i_srec_valid,
  input rec_t                  i_srec,
  input logic                  i_awready,
  input logic                  i_wready,
  input logic                  i_bvalid,
  input logic [           1:0] i_bresp,
  input logic                  i_pick
);

  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned AGE_W = 8;

  logic                  vrec_ready;
  logic                  srec_ready;
  logic                  idle;
  logic                  error;
  logic                  beat;
  logic                  awvalid;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bready;

  // Unit under proof
  ty_fps_wr u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_stop         (i_stop),
    .i_vox_addr     (i_vox_addr),
    .i_smp_addr     (i_smp_addr),
    .i_start        (i_start),
    .i_vrec_valid   (i_vrec_valid),
    .o_vrec_ready   (vrec_ready),
    .i_vrec         (i_vrec),
    .i_srec_valid   (i_srec_valid),
    .o_srec_ready   (srec_ready),
    .i_srec         (i_srec),
    .o_idle         (idle),
    .o_error        (error),
    .o_beat         (beat),
    .o_m_axi_awvalid(awvalid),
    .i_m_axi_awready(i_awready),
    .o_m_axi_awid   (awid),
    .o_m_axi_awaddr (awaddr),
    .o_m_axi_awlen  (awlen),
    .o_m_axi_awsize (awsize),
    .o_m_axi_awburst(awburst),
    .o_m_axi_wvalid (wvalid),
    .i_m_axi_wready (i_wready),
    .o_m_axi_wdata  (wdata),
    .o_m_axi_wstrb  (wstrb),
    .o_m_axi_wlast  (wlast),
    .i_m_axi_bvalid (i_bvalid),
    .o_m_axi_bready (bready),
    .i_m_axi_bid    (AXI_WR_ID),
    .i_m_axi_bresp  (i_bresp)
  );

  // Properties, shared with the top-level testbench
  fv_fps_wr_props #(
    .CNT_W(CNT_W)
  ) u_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_stop         (i_stop),
    .i_vox_addr     (i_vox_addr),
    .i_smp_addr     (i_smp_addr),
    .i_start        (i_start),
    .i_vrec_valid   (i_vrec_valid),
    .o_vrec_ready   (vrec_ready),
    .i_vrec         (i_vrec),
    .i_srec_valid   (i_srec_valid),
    .o_srec_ready   (srec_ready),
    .i_srec         (i_srec),
    .o_idle         (idle),
    .o_m_axi_awvalid(awvalid),
    .i_m_axi_awready(i_awready),
    .o_m_axi_awid   (awid),
    .o_m_axi_awaddr (awaddr),
    .o_m_axi_awlen  (awlen),
    .o_m_axi_awsize (awsize),
    .o_m_axi_awburst(awburst),
    .o_m_axi_wvalid (wvalid),
    .i_m_axi_wready (i_wready),
    .o_m_axi_wdata  (wdata),
    .o_m_axi_wstrb  (wstrb),
    .o_m_axi_wlast  (wlast),
    .i_m_axi_bvalid (i_bvalid),
    .o_m_axi_bready (bready),
    .i_m_axi_bresp  (i_bresp),
    .i_pick         (i_pick)
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  // Record sources as the top level drives them: an open voxel array is closed before any
  // sample record, no record after its array is closed or after a stop, and a waiting record
  // holds
  logic vox_closed_r;
  logic smp_closed_r;
  logic smp_seen_r;
  logic vox_seen_r;
  logic stop_seen_r;
  logic started_r;
  logic vrec_taken;
  logic srec_taken;

  assign vrec_taken = i_vrec_valid && vrec_ready && !i_stop;
  assign srec_taken = i_srec_valid && srec_ready && !i_stop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) started_r <= 1'b0;
    else if (i_start) started_r <= 1'b1;
  end

  logic error_r;
  logic stop_r;
  logic idle_r;

  always_ff @(posedge i_clk) begin
    error_r <= i_rst_n && error;
    stop_r  <= i_rst_n && i_stop;
    idle_r  <= idle;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      vox_closed_r <= 1'b0;
      smp_closed_r <= 1'b0;
      smp_seen_r   <= 1'b0;
      vox_seen_r   <= 1'b0;
      stop_seen_r  <= 1'b0;
    end else begin
      if (vrec_taken && i_vrec.last) vox_closed_r <= 1'b1;
      if (srec_taken && i_srec.last) smp_closed_r <= 1'b1;
      if (srec_taken) smp_seen_r <= 1'b1;
      if (vrec_taken) vox_seen_r <= 1'b1;
      if (i_stop) stop_seen_r <= 1'b1;
    end
  end

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
    if (!i_rst_n) assume (!i_start && !i_stop && !i_bvalid);
    assume (!(i_vrec_valid && i_srec_valid));
    if (i_start) assume (idle && !i_stop && !i_vrec_valid && !i_srec_valid);
    if (i_start) assume (i_vox_addr[BEAT_SHIFT-1:0] == '0 && i_smp_addr[BEAT_SHIFT-1:0] == '0);
    if (vox_closed_r || smp_seen_r || stop_seen_r || !started_r) assume (!i_vrec_valid);
    if (smp_closed_r || stop_seen_r || !started_r || (vox_seen_r && !vox_closed_r)) begin
      assume (!i_srec_valid);
    end

    // Control stops the job in the cycle after an error response and holds stop while the
    // writer is busy
    if (past_valid && i_rst_n && !i_start) begin
      if (error_r || (stop_r && !idle_r)) assume (i_stop);
    end

    // Memory answers only bursts whose last W beat it has taken
    if (i_bvalid) assume (u_props.b_owed_r != '0);
  end

  always_ff @(posedge i_clk) begin
    if (past_valid && i_rst_n && $past(i_rst_n) && !i_stop) begin
      if ($past(i_vrec_valid && !vrec_ready && !i_stop)) assume (i_vrec_valid && i_vrec == $past(i_vrec));
      if ($past(i_srec_valid && !srec_ready && !i_stop)) assume (i_srec_valid && i_srec == $past(i_srec));
    end
  end

`ifdef PROGRESS
  // Memory takes every AW and W at once and answers within B_WAIT cycles, and nothing stops
  logic [AGE_W-1:0] b_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_bvalid || u_props.b_owed_r == '0) b_wait_r <= '0;
    else if (b_wait_r != '1) b_wait_r <= b_wait_r + 1'b1;
  end

  always_comb begin
    if (i_rst_n) assume (i_awready && i_wready && !i_stop && i_bresp == AXI_RESP_OKAY);
    if (i_rst_n && u_props.b_owed_r != '0 && b_wait_r >= AGE_W'(B_WAIT)) assume (i_bvalid);
  end

  // The tracked record is due once its array is closed or a full burst follows it
  logic             due;
  logic [AGE_W-1:0] age_r;

  assign due = u_props.track_r &&
               ((vox_closed_r && u_props.track_pos_r < u_props.vox_taken_r) || smp_closed_r ||
                u_props.taken_r - u_props.track_pos_r >= AXI_MAX_BEATS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !due) age_r <= '0;
    else if (age_r != '1) age_r <= age_r + 1'b1;
  end

  p_progress :
  assert property (@(posedge i_clk) !i_rst_n || age_r < AGE_W'(BOUND));
`ifndef FORMAL
  s_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due |-> age_r < AGE_W'(BOUND));
`endif
`endif

`ifdef COVER
  // Reach the tracked beat, a burst to a 4 KiB boundary, a sample burst after voxel records, and
  // an error response followed by a stop
  always_comb begin
    if (i_rst_n) begin
      cover (wvalid && u_props.track_r && u_props.w_pos_r == u_props.track_pos_r);
      cover (awvalid && awaddr[11:4] + 8'(awlen) == 8'hFF);
      cover (awvalid && !u_props.aw_voxel && u_props.vox_taken_r != '0);
      cover (u_props.stopped_r && error_r && i_stop);
    end
  end
`endif

endmodule
