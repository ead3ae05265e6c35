// Attention datapath

module ty_attn
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
#(
    parameter bit BIAS_EN = 1'b1
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_flush,
    input logic     i_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the shape, the bias switch and the scales matter here
    input job_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic     o_bias_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Unused when BIAS_EN is 0
    input  logic     i_bias_req_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output rd_req_t  o_bias_req,
    /* verilator lint_off UNUSEDSIGNAL */
    // Unused when BIAS_EN is 0
    input  logic     i_bias_beat_valid,
    input  rd_beat_t i_bias_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_err_valid,

    input  logic       i_qrow_valid,
    output logic       o_qrow_ready,
    input  qrow_t      i_qrow,
    input  logic       i_k_valid,
    output logic       o_k_ready,
    input  kv_beat_t   i_k,
    output logic       o_vreq_valid,
    input  logic       i_vreq_ready,
    output query_idx_t o_vreq_qidx,
    input  logic       i_v_valid,
    output logic       o_v_ready,
    input  kv_beat_t   i_v,

    output logic      o_res_valid,
    input  logic      i_res_ready,
    output attn_res_t o_res,
    output logic      o_evt_mac_busy
);

  localparam int unsigned OUT_BEATS_W = 2;
  localparam int unsigned AV_LAT = 4;
  localparam int unsigned GRP_CNT_W = $clog2(GROUP_DEPTH + 1);
  localparam int unsigned RES_CNT_W = $clog2(RESULT_QUERIES + 1);

  logic clear;
  assign clear = i_flush || i_start;

  // Job shape
  logic  [      2:0] c_log2_r;
  logic  [      1:0] h_log2_r;
  logic  [      2:0] d_log2_r;
  logic              bias_on_r;
  fp32_t [MAX_H-1:0] scale_r;

  // Scales feed the softmax multipliers, so they come from flops
  always_ff @(posedge i_clk) begin
    if (i_start) scale_r <= i_cfg.head_scale;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_log2_r  <= 3'd6;
      h_log2_r  <= '0;
      d_log2_r  <= 3'd6;
      bias_on_r <= 1'b0;
    end else if (i_start) begin
      c_log2_r  <= i_cfg.c_log2;
      h_log2_r  <= i_cfg.h_log2;
      d_log2_r  <= i_cfg.c_log2 - 3'(i_cfg.h_log2);
      bias_on_r <= i_cfg.bias_on && BIAS_EN;
    end
  end

  // Hold the input readies low while in reset, because the queues reset ready
  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) live_r <= 1'b0;
    else live_r <= 1'b1;
  end

  // Query rows
  logic  qrow_valid;
  logic  qrow_room;
  logic  qrow_pop;
  qrow_t qrow;

  assign o_qrow_ready = qrow_room && live_r;

  ty_fifo #(
      .DATA_W($bits(qrow_t)),
      .DEPTH (2)
  ) u_qrow_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(i_qrow_valid && live_r),
      .o_ready(qrow_room),
      .i_data (i_qrow),
      .o_valid(qrow_valid),
      .i_ready(qrow_pop),
      .o_data (qrow),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy is not needed
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Bias table
  logic                           bias_ready;
  fp32_t [OFFSETS-1:0][MAX_H-1:0] bias_table;

  if (BIAS_EN) begin : g_bias
    ty_attn_bias u_bias (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_start     (i_start),
        .i_cfg       (i_cfg),
        .o_req_valid (o_bias_req_valid),
        .i_req_ready (i_bias_req_ready),
        .o_req       (o_bias_req),
        .i_beat_valid(i_bias_beat_valid),
        .i_beat      (i_bias_beat),
        .o_ready     (bias_ready),
        .o_err_valid (o_err_valid),
        .o_table     (bias_table)
    );
  end else begin : g_no_bias
    assign o_bias_req_valid = 1'b0;
    assign o_bias_req       = '0;
    assign o_err_valid      = 1'b0;
    assign bias_ready       = 1'b1;
    assign bias_table       = '0;
  end

  // K staging
  logic                                              k_room;
  logic                                              k_staged;
  query_idx_t                                        k_qidx;
  logic       [  STAGE_CNT_W-1:0]                    k_count;
  logic       [        MAX_K-1:0][OFFSET_W-1:0]      k_off;
  logic       [GATHER_POINTS-1:0][   MAX_C-1:0][7:0] k_rows;
  logic                                              qk_go;
  logic                                              qk_last;
  logic       [  STAGE_ROW_W-1:0]                    qk_group_r;

  assign o_k_ready = k_room && live_r;

  ty_attn_stage #(
      .KEEP_OFF(BIAS_EN)
  ) u_k_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (clear),
      .i_beat_valid(i_k_valid && live_r),
      .o_beat_ready(k_room),
      .i_beat      (i_k),
      .o_valid     (k_staged),
      .o_qidx      (k_qidx),
      .o_count     (k_count),
      .o_off       (k_off),
      .i_rd_en     (qk_go),
      .i_rd_row    (qk_group_r),
      .i_rd_banks  ('1),
      .i_rd_done   (qk_go && qk_last),
      .o_rows      (k_rows)
  );

  // V staging
  logic                                           v_room;
  logic                                           v_staged;
  query_idx_t                                     v_qidx;
  logic       [  STAGE_CNT_W-1:0]                 v_count;
  logic       [GATHER_POINTS-1:0][MAX_C-1:0][7:0] v_rows;
  logic                                           av_go;
  logic                                           av_last;
  logic       [       PAIR_W-1:0]                 av_pair_r;
  logic       [GATHER_POINTS-1:0]                 av_banks;

  assign o_v_ready = v_room && live_r;
  assign av_banks  = av_pair_r[0] ? 4'b1100 : 4'b0011;

  ty_attn_stage #(
      .KEEP_OFF(1'b0)
  ) u_v_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (clear),
      .i_beat_valid(i_v_valid && live_r),
      .o_beat_ready(v_room),
      .i_beat      (i_v),
      .o_valid     (v_staged),
      .o_qidx      (v_qidx),
      .o_count     (v_count),
      // verilator lint_off PINCONNECTEMPTY
      // Offsets only matter for the bias, which comes with K
      .o_off       (),
      // verilator lint_on PINCONNECTEMPTY
      .i_rd_en     (av_go),
      .i_rd_row    (av_pair_r[PAIR_W-1:1]),
      .i_rd_banks  (av_banks),
      .i_rd_done   (av_go && av_last),
      .o_rows      (v_rows)
  );

  // Weights from the softmax
  logic                              wrow_valid;
  sm_wrow_t                          wrow;
  logic                              wsum_valid;
  sm_wsum_t                          wsum_head;
  logic                              sm_start;
  query_idx_t                        sm_start_qidx;
  logic                              group_pop;

  // Q.K issue: one group of four keys a cycle from a complete query, with
  // room in the group queue reserved at issue
  logic       [STAGE_CNT_W-1:0]      qk_base;
  logic       [GROUP_CNT_W-1:0]      qk_left;
  logic       [GROUP_CNT_W-1:0]      qk_keys;
  logic       [  GRP_CNT_W-1:0]      grp_used_r;
  logic       [      MAX_C-1:0][7:0] q_masked;
  qk_tag_t                           qk_tag;

  always_comb begin
    qk_base = STAGE_CNT_W'({qk_group_r, 2'b00});
    qk_left = GROUP_CNT_W'(k_count - qk_base);
    qk_last = k_count <= qk_base + STAGE_CNT_W'(GATHER_POINTS);
    qk_keys = qk_last ? qk_left : GROUP_CNT_W'(GATHER_POINTS);
    for (int c = 0; c < MAX_C; c++) q_masked[c] = (c < (1 << c_log2_r)) ? qrow.q[c] : 8'd0;
    qk_tag.qidx  = k_qidx;
    qk_tag.last  = qk_last;
    qk_tag.count = qk_keys;
    for (int g = 0; g < GATHER_POINTS; g++) begin
      qk_tag.off[g] = (GROUP_CNT_W'(g) < qk_keys) ? k_off[{qk_group_r, 2'(g)}] : '0;
    end
  end

  assign qk_go = k_staged && qrow_valid && bias_ready && (grp_used_r < GRP_CNT_W'(GROUP_DEPTH));
  assign qrow_pop = qk_go && qk_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      qk_group_r <= '0;
      grp_used_r <= '0;
    end else begin
      if (qk_go) qk_group_r <= qk_last ? '0 : qk_group_r + 1'b1;
      grp_used_r <= grp_used_r + GRP_CNT_W'(qk_go) - GRP_CNT_W'(group_pop);
    end
  end

  // A.V issue: the two keys of one weight row a cycle. Q.K goes first,
  // because its query then enters the long softmax latency sooner, and the
  // cache holds each selection until its V request.
  logic [RES_CNT_W-1:0] res_used_r;
  logic                 res_pop;

  assign av_last = wrow.last;
  assign av_go = v_staged && wrow_valid && wsum_valid && !qk_go
      && !(av_last && res_used_r >= RES_CNT_W'(RESULT_QUERIES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) av_pair_r <= '0;
    else if (av_go) av_pair_r <= av_last ? '0 : av_pair_r + 1'b1;
  end

  // Operands, registered beside the staging read
  logic                                                  mac_qk_r;
  logic                                                  mac_av_r;
  logic                                                  mac_first_r;
  logic                                                  mac_last_r;
  qk_tag_t                                               mac_tag_r;
  logic    [GATHER_POINTS-1:0]                           mac_k_keys_r;
  logic    [     ROW_KEYS-1:0]                           mac_v_keys_r;
  logic                                                  mac_v_high_r;
  logic    [        MAX_C-1:0][       7:0]               mac_q_r;
  logic    [     ROW_KEYS-1:0][ MAX_H-1:0][WEIGHT_W-1:0] mac_w_r;
  logic    [        MAX_H-1:0][WSUM_W-1:0]               mac_wsum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      mac_qk_r <= 1'b0;
      mac_av_r <= 1'b0;
    end else begin
      mac_qk_r <= qk_go;
      mac_av_r <= av_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (qk_go) begin
      mac_tag_r <= qk_tag;
      mac_q_r   <= q_masked;
      for (int g = 0; g < GATHER_POINTS; g++) mac_k_keys_r[g] <= GROUP_CNT_W'(g) < qk_keys;
    end
    if (av_go) begin
      mac_first_r  <= (av_pair_r == '0);
      mac_last_r   <= av_last;
      mac_v_keys_r <= wrow.key_valid;
      mac_v_high_r <= av_pair_r[0];
      mac_wsum_r   <= wsum_head.wsum;
      for (int b = 0; b < ROW_KEYS; b++) begin
        for (int h = 0; h < MAX_H; h++) begin
          mac_w_r[b][h] <= wrow.key_valid[b] ? wrow.weight[b*MAX_H+h] : '0;
        end
      end
    end
  end

  // Zero the rows of absent keys, so unwritten staging data never reaches a sum
  logic [GATHER_POINTS-1:0][MAX_C-1:0][7:0] mac_k;
  logic [     ROW_KEYS-1:0][MAX_C-1:0][7:0] mac_v;

  always_comb begin
    for (int g = 0; g < GATHER_POINTS; g++) mac_k[g] = mac_k_keys_r[g] ? k_rows[g] : '0;
    for (int b = 0; b < ROW_KEYS; b++) begin
      mac_v[b] = '0;
      if (mac_v_keys_r[b]) mac_v[b] = v_rows[ROW_KEYS*mac_v_high_r+b];
    end
  end

  logic                                   mac_qk_valid;
  qk_tag_t                                mac_qk_tag;
  logit_t  [GATHER_POINTS-1:0][MAX_H-1:0] mac_logit;
  logic                                   mac_av_valid;
  logic    [        MAX_C-1:0][ACC_W-1:0] mac_acc;

  ty_attn_mac u_mac (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (clear),
      .i_d_log2  (d_log2_r),
      .i_qk_valid(mac_qk_r),
      .i_qk_tag  (mac_tag_r),
      .i_q       (mac_q_r),
      .i_k       (mac_k),
      .o_qk_valid(mac_qk_valid),
      .o_qk_tag  (mac_qk_tag),
      .o_logit   (mac_logit),
      .i_av_valid(mac_av_r),
      .i_av_first(mac_first_r),
      .i_av_last (mac_last_r),
      .i_w       (mac_w_r),
      .i_v       (mac_v),
      .o_av_valid(mac_av_valid),
      .o_acc     (mac_acc)
  );

  // Every Q.K op is one group for the softmax
  sm_group_t group;

  always_comb begin
    group.qidx  = mac_qk_tag.qidx;
    group.last  = mac_qk_tag.last;
    group.count = mac_qk_tag.count;
    group.off   = mac_qk_tag.off;
    group.logit = mac_logit;
  end

  ty_attn_softmax #(
      .BIAS_EN(BIAS_EN)
  ) u_softmax (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (clear),
      .i_h_log2     (h_log2_r),
      .i_scale      (scale_r),
      .i_bias_on    (bias_on_r),
      .i_bias       (bias_table),
      .i_group_valid(mac_qk_valid),
      .i_group      (group),
      .o_group_pop  (group_pop),
      .o_wrow_valid (wrow_valid),
      .o_wrow       (wrow),
      .i_wrow_pop   (av_go),
      .o_wsum_valid (wsum_valid),
      .o_wsum       (wsum_head),
      .i_wsum_pop   (av_go && av_last),
      .o_start      (sm_start),
      .o_start_qidx (sm_start_qidx)
  );

  // Value requests, one for each query as its weights start
  logic       vreq_valid;
  logic       vreq_room;
  query_idx_t vreq_qidx;

  ty_fifo #(
      .DATA_W(QUERY_IDX_W),
      .DEPTH (SM_QUERIES)
  ) u_vreq_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(sm_start),
      // verilator lint_off PINCONNECTEMPTY
      // Room is reserved ahead by counts of rows or queries
      .o_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .i_data (sm_start_qidx),
      .o_valid(vreq_valid),
      .i_ready(vreq_room),
      .o_data (vreq_qidx),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy is not needed
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  ty_skid #(
      .DATA_W(QUERY_IDX_W)
  ) u_vreq_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(vreq_valid),
      .o_ready(vreq_room),
      .i_data (vreq_qidx),
      .o_valid(o_vreq_valid),
      .i_ready(i_vreq_ready),
      .o_data (o_vreq_qidx)
  );

  // Weight sums travel beside the accumulators
  logic [ MAX_H-1:0][WSUM_W-1:0] wsum_pipe_r[AV_LAT];
  logic [AV_LAT-1:0]             end_pipe_r;

  always_ff @(posedge i_clk) begin
    if (mac_av_r && mac_last_r) wsum_pipe_r[0] <= mac_wsum_r;
    for (int i = 1; i < AV_LAT; i++) if (end_pipe_r[i-1]) wsum_pipe_r[i] <= wsum_pipe_r[i-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) end_pipe_r <= '0;
    else end_pipe_r <= {end_pipe_r[AV_LAT-2:0], mac_av_r && mac_last_r};
  end

  // Finished queries, two at most, with room reserved by the last A.V op
  av_result_t result_in;
  av_result_t result;
  logic       result_valid;

  always_comb begin
    result_in.wsum = wsum_pipe_r[AV_LAT-1];
    for (int c = 0; c < MAX_C; c++) result_in.acc[c] = (c < (1 << c_log2_r)) ? mac_acc[c] : '0;
  end

  ty_skid #(
      .DATA_W($bits(av_result_t))
  ) u_result_slots (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(mac_av_valid),
      // verilator lint_off PINCONNECTEMPTY
      // Room is reserved by the last A.V op of each query
      .o_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .i_data (result_in),
      .o_valid(result_valid),
      .i_ready(res_pop),
      .o_data (result)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      res_used_r <= '0;
    end else begin
      res_used_r <= res_used_r + RES_CNT_W'(av_go && av_last) - RES_CNT_W'(res_pop);
    end
  end

  // Result beats, sixteen channels each
  logic      [OUT_BEATS_W-1:0] out_beat_r;
  logic      [OUT_BEATS_W-1:0] out_last_beat;
  logic                        out_ready;
  attn_res_t                   out_data;

  assign out_last_beat = (c_log2_r <= 3'd4) ? '0 : OUT_BEATS_W'((1 << (c_log2_r - 3'd4)) - 1);
  assign res_pop       = result_valid && out_ready && (out_beat_r == out_last_beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      out_beat_r <= '0;
    end else if (result_valid && out_ready) begin
      out_beat_r <= (out_beat_r == out_last_beat) ? '0 : out_beat_r + 1'b1;
    end
  end

  always_comb begin
    out_data.first = (out_beat_r == '0);
    out_data.last  = (out_beat_r == out_last_beat);
    out_data.wsum  = result.wsum;
    for (int i = 0; i < VALUE_LANES; i++) begin
      out_data.acc[i] = result.acc[VALUE_LANES*out_beat_r+i];
    end
  end

  ty_skid #(
      .DATA_W($bits(attn_res_t))
  ) u_res_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(result_valid),
      .o_ready(out_ready),
      .i_data (out_data),
      .o_valid(o_res_valid),
      .i_ready(i_res_ready),
      .o_data (o_res)
  );

  // Lane activity
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_evt_mac_busy <= 1'b0;
    else o_evt_mac_busy <= (qk_go && qk_keys != '0) || (av_go && wrow.key_valid != '0);
  end

`ifndef SYNTHESIS
  a_qrow_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) qk_go |-> qrow.qidx == k_qidx);
  a_value_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    av_go |-> v_qidx == wsum_head.qidx);
  a_weight_keys :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    av_go |-> wrow.key_valid[0] == (STAGE_CNT_W'({av_pair_r, 1'b0}) < v_count)
        && wrow.key_valid[1] == (STAGE_CNT_W'({av_pair_r, 1'b1}) < v_count));
  a_weight_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    av_go |-> av_last == (STAGE_CNT_W'({av_pair_r, 1'b0}) + STAGE_CNT_W'(ROW_KEYS) >= v_count));
  a_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) !(qk_go && av_go));
  a_group_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    grp_used_r <= GRP_CNT_W'(GROUP_DEPTH));
  a_result_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    mac_av_valid == end_pipe_r[AV_LAT-1]);
  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    res_used_r <= RES_CNT_W'(RESULT_QUERIES));
  a_vreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    o_vreq_valid && !i_vreq_ready |=> o_vreq_valid && $stable(
      o_vreq_qidx
  ));
  a_res_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res
  ));
`endif

endmodule
