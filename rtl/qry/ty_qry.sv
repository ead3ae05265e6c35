// Query streams

module ty_qry
  import ty_pta_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_flush,
    input logic     i_start,
    // The query streams read only their own descriptor fields
    /* verilator lint_off UNUSEDSIGNAL */
    input job_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic     o_qp_req_valid,
    input  logic     i_qp_req_ready,
    output rd_req_t  o_qp_req,
    input  logic     i_qp_beat_valid,
    input  rd_beat_t i_qp_beat,

    output logic     o_qr_req_valid,
    input  logic     i_qr_req_ready,
    output rd_req_t  o_qr_req,
    input  logic     i_qr_beat_valid,
    input  rd_beat_t i_qr_beat,

    output logic   o_query_valid,
    input  logic   i_query_ready,
    output query_t o_query,

    output logic  o_qrow_valid,
    input  logic  i_qrow_ready,
    output qrow_t o_qrow
);

  // Q buffer of 32 queries covers the lookahead of the expansion and the pipeline behind it
  localparam int unsigned QP_BUF_BEATS = 32;
  localparam int unsigned QP_MAX_BURST = 16;
  localparam int unsigned QR_BUF_BEATS = 64;
  localparam int unsigned QR_MAX_BURST = 16;
  localparam int unsigned BEATS_W = 18;
  localparam int unsigned QP_LANES = AXI_BEAT_BYTES / 8;
  localparam int unsigned QP_LANE_W = $clog2(QP_LANES);
  localparam int unsigned REC_W = 64;
  localparam int unsigned QROW_BEATS = (MAX_C * 8) / AXI_DATA_W;

  logic  [QUERY_IDX_W-1:0] count_r;
  logic                    start_r;
  addr_t                   src_r;
  addr_t                   aux_r;
  logic  [    BEATS_W-1:0] qp_beats;
  logic  [    BEATS_W-1:0] qr_beats;

  // Job parameters
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      count_r <= i_cfg.count;
      src_r   <= i_cfg.src_addr;
      aux_r   <= i_cfg.aux_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) start_r <= 1'b0;
    else start_r <= i_start;
  end

  assign qp_beats = BEATS_W'((32'(count_r) + QP_LANES - 1) >> QP_LANE_W);
  assign qr_beats = BEATS_W'(32'(count_r) * QROW_BEATS);

  // Query records
  logic                           qp_valid;
  logic                           qp_pop;
  beat_t                          qp_data;
  query_idx_t                     qp_idx_r;
  logic                           qp_skid_ready;
  logic                           qp_take;
  logic                           qp_last;
  logic       [REC_W-COORD_W-1:0] qp_rec;
  query_t                         qp_push;

  ty_stream_rd #(
      .BUF_BEATS(QP_BUF_BEATS),
      .MAX_BURST(QP_MAX_BURST),
      .BEATS_W  (BEATS_W)
  ) u_records (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_start     (start_r),
      .i_stop      (1'b0),
      .i_addr      (src_r),
      .i_beats     (qp_beats),
      .o_req_valid (o_qp_req_valid),
      .i_req_ready (i_qp_req_ready),
      .o_req       (o_qp_req),
      .i_beat_valid(i_qp_beat_valid),
      .i_beat      (i_qp_beat),
      .o_valid     (qp_valid),
      .i_ready     (qp_pop),
      .o_data      (qp_data)
  );

  assign qp_rec  = qp_data[qp_idx_r[QP_LANE_W-1:0]*REC_W+:REC_W-COORD_W];
  assign qp_last = (qp_idx_r == count_r - 1'b1);
  assign qp_take = !start_r && (qp_idx_r != count_r) && qp_valid && qp_skid_ready;
  assign qp_pop  = qp_take && ((&qp_idx_r[QP_LANE_W-1:0]) || qp_last);

  always_comb begin
    qp_push.qidx = qp_idx_r;
    qp_push.x    = qp_rec[0*COORD_W+:COORD_W];
    qp_push.y    = qp_rec[1*COORD_W+:COORD_W];
    qp_push.z    = qp_rec[2*COORD_W+:COORD_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || start_r) qp_idx_r <= '0;
    else if (qp_take) qp_idx_r <= qp_idx_r + 1'b1;
  end

  ty_skid #(
      .DATA_W($bits(query_t))
  ) u_query_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(qp_take),
      .o_ready(qp_skid_ready),
      .i_data (qp_push),
      .o_valid(o_query_valid),
      .i_ready(i_query_ready),
      .o_data (o_query)
  );

  // Q rows, two beats a query
  logic       qr_valid;
  logic       qr_pop;
  beat_t      qr_data;
  query_idx_t qr_idx_r;
  logic       qr_high_r;
  beat_t      qr_low_r;
  logic       qr_skid_ready;
  logic       qr_push_valid;
  qrow_t      qr_push;

  ty_stream_rd #(
      .BUF_BEATS(QR_BUF_BEATS),
      .MAX_BURST(QR_MAX_BURST),
      .BEATS_W  (BEATS_W)
  ) u_rows (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_start     (start_r),
      .i_stop      (1'b0),
      .i_addr      (aux_r),
      .i_beats     (qr_beats),
      .o_req_valid (o_qr_req_valid),
      .i_req_ready (i_qr_req_ready),
      .o_req       (o_qr_req),
      .i_beat_valid(i_qr_beat_valid),
      .i_beat      (i_qr_beat),
      .o_valid     (qr_valid),
      .i_ready     (qr_pop),
      .o_data      (qr_data)
  );

  assign qr_push_valid = !start_r && qr_valid && qr_high_r && qr_skid_ready;
  assign qr_pop = !start_r && qr_valid && (!qr_high_r || qr_skid_ready);
  assign qr_push = '{qidx: qr_idx_r, q: {qr_data, qr_low_r}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || start_r) begin
      qr_idx_r  <= '0;
      qr_high_r <= 1'b0;
    end else if (qr_pop) begin
      qr_high_r <= !qr_high_r;
      if (qr_high_r) qr_idx_r <= qr_idx_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (qr_pop && !qr_high_r) qr_low_r <= qr_data;
  end

  ty_skid #(
      .DATA_W($bits(qrow_t))
  ) u_qrow_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(qr_push_valid),
      .o_ready(qr_skid_ready),
      .i_data (qr_push),
      .o_valid(o_qrow_valid),
      .i_ready(i_qrow_ready),
      .o_data (o_qrow)
  );

`ifndef SYNTHESIS
  a_query_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_query_valid && !i_query_ready |=> o_query_valid && $stable(
      o_query
  ));
  a_qrow_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_qrow_valid && !i_qrow_ready |=> o_qrow_valid && $stable(
      o_qrow
  ));
  a_query_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || start_r)
    qp_take |-> qp_idx_r < count_r);
  a_qrow_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || start_r)
    qr_push_valid |-> qr_idx_r < count_r);
`endif

endmodule
