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
  localparam int unsigned SPAN_W = 4;

  logic clear;
  assign clear = i_flush || i_start;

  // Job shape
  logic [2:0] c_log2_r;
  logic [1:0] h_log2_r;
  logic [2:0] d_log2_r;
  logic       bias_on_r;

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

  // Input staging
  logic     qrow_valid;
  logic     qrow_pop;
  qrow_t    qrow;
  logic     k_valid;
  logic     k_pop;
  logic     v_valid;
  logic     v_pop;
  // verilator lint_off UNUSEDSIGNAL
  // Row counts mark the start of a query, and V offsets repeat those of K
  kv_beat_t k_beat;
  kv_beat_t v_beat;
  // verilator lint_on UNUSEDSIGNAL

  ty_fifo #(
      .DATA_W($bits(qrow_t)),
      .DEPTH (2)
  ) u_qrow_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(i_qrow_valid),
      .o_ready(o_qrow_ready),
      .i_data (i_qrow),
      .o_valid(qrow_valid),
      .i_ready(qrow_pop),
      .o_data (qrow),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy is not needed
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  ty_fifo #(
      .DATA_W($bits(kv_beat_t)),
      .DEPTH (2)
  ) u_k_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(i_k_valid),
      .o_ready(o_k_ready),
      .i_data (i_k),
      .o_valid(k_valid),
      .i_ready(k_pop),
      .o_data (k_beat),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy is not needed
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  ty_fifo #(
      .DATA_W($bits(kv_beat_t)),
      .DEPTH (2)
  ) u_v_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(i_v_valid),
      .o_ready(o_v_ready),
      .i_data (i_v),
      .o_valid(v_valid),
      .i_ready(v_pop),
      .o_data (v_beat),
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

  // Q.K issue, one K beat a cycle, with room in the group queue for what
  // the beat completes
  logic                           qk_go;
  logic                           av_go;
  logic    [GROUP_CNT_W-1:0]      k_count;
  logic    [     SPAN_W-1:0]      qk_total;
  logic    [            1:0]      qk_groups;
  logic    [GROUP_CNT_W-1:0]      qk_carry_r;
  logic                           qk_block_r;
  logic    [  GRP_CNT_W-1:0]      grp_used_r;
  logic                           group_pop;
  logic    [      MAX_C-1:0][7:0] q_masked;
  qk_tag_t                        qk_tag;

  always_comb begin
    k_count = '0;
    for (int g = 0; g < GATHER_POINTS; g++) k_count = k_count + GROUP_CNT_W'(k_beat.valid[g]);
    qk_total = SPAN_W'(qk_carry_r) + SPAN_W'(k_count);
    if (k_beat.last) qk_groups = (qk_total > SPAN_W'(GATHER_POINTS)) ? 2'd2 : 2'd1;
    else qk_groups = (qk_total >= SPAN_W'(GATHER_POINTS)) ? 2'd1 : 2'd0;
    for (int c = 0; c < MAX_C; c++) q_masked[c] = (c < (1 << c_log2_r)) ? qrow.q[c] : 8'd0;
    qk_tag.qidx  = k_beat.qidx;
    qk_tag.last  = k_beat.last;
    qk_tag.count = k_count;
    qk_tag.off   = BIAS_EN ? k_beat.off : '0;
  end

  assign qk_go = k_valid && qrow_valid && bias_ready && !av_go && !qk_block_r
      && (grp_used_r <= GRP_CNT_W'(GROUP_DEPTH - 2));
  assign k_pop = qk_go;
  assign qrow_pop = qk_go && k_beat.last;

  // A final beat that overfills a group leaves its rest for the next
  // cycle, so the following cycle issues no Q.K to keep the packer free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      qk_carry_r <= '0;
      qk_block_r <= 1'b0;
      grp_used_r <= '0;
    end else begin
      if (qk_go) begin
        if (k_beat.last) qk_carry_r <= '0;
        else if (qk_total >= SPAN_W'(GATHER_POINTS)) qk_carry_r <= GROUP_CNT_W'(qk_total - 4'd4);
        else qk_carry_r <= GROUP_CNT_W'(qk_total);
      end
      qk_block_r <= qk_go && k_beat.last && (qk_total > SPAN_W'(GATHER_POINTS));
      grp_used_r <= grp_used_r + (qk_go ? GRP_CNT_W'(qk_groups) : '0) - GRP_CNT_W'(group_pop);
    end
  end

  // Weights from the softmax
  logic                                wrow_valid;
  sm_wrow_t                            wrow;
  logic                                wrow_pop;
  logic                                wsum_valid;
  sm_wsum_t                            wsum_head;
  logic                                wsum_pop;
  logic                                sm_done;
  query_idx_t                          sm_done_qidx;

  // A.V issue, up to two keys a cycle. Slot 0 takes even keys and slot 1
  // odd keys, so each cycle uses one weight row.
  logic       [GATHER_POINTS-1:0]      v_used_r;
  logic       [GATHER_POINTS-1:0]      remaining;
  logic       [GATHER_POINTS-1:0]      taken;
  logic       [              1:0]      first_g;
  logic                                has_key;
  logic       [     ROW_KEYS-1:0]      slot_used;
  logic       [     ROW_KEYS-1:0][1:0] slot_g;
  logic                                beat_done;
  logic                                op_last;
  logic                                wrow_done;
  logic       [    SEL_CNT_W-1:0]      av_key_r;
  logic                                av_first_r;
  logic       [    RES_CNT_W-1:0]      res_used_r;
  logic                                res_pop;

  always_comb begin
    remaining = v_beat.valid & ~v_used_r;
    first_g   = '0;
    has_key   = 1'b0;
    for (int g = GATHER_POINTS - 1; g >= 0; g--) begin
      if (remaining[g]) begin
        first_g = 2'(g);
        has_key = 1'b1;
      end
    end
    slot_used = '0;
    slot_g[0] = first_g;
    slot_g[1] = av_key_r[0] ? first_g : first_g + 1'b1;
    taken     = '0;
    if (has_key) begin
      taken[first_g] = 1'b1;
      if (av_key_r[0]) begin
        slot_used[1] = 1'b1;
      end else begin
        slot_used[0] = 1'b1;
        if (first_g != 2'd3 && remaining[first_g+1'b1]) begin
          slot_used[1]        = 1'b1;
          taken[first_g+1'b1] = 1'b1;
        end
      end
    end
    beat_done = ((remaining & ~taken) == '0);
    op_last   = beat_done && v_beat.last;
    wrow_done = slot_used[1] || (slot_used[0] && !wrow.key_valid[1]) || (wrow.key_valid == '0);
  end

  assign av_go = v_valid && wrow_valid && wsum_valid
      && !(op_last && res_used_r >= RES_CNT_W'(RESULT_QUERIES));
  assign v_pop = av_go && beat_done;
  assign wrow_pop = av_go && wrow_done;
  assign wsum_pop = av_go && op_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      v_used_r   <= '0;
      av_key_r   <= '0;
      av_first_r <= 1'b1;
    end else if (av_go) begin
      v_used_r   <= beat_done ? '0 : v_used_r | taken;
      av_key_r   <= op_last ? '0 : av_key_r + SEL_CNT_W'(slot_used[0]) + SEL_CNT_W'(slot_used[1]);
      av_first_r <= op_last;
    end
  end

  // Zero the rows of empty gather lanes, so their unwritten bank data never reaches a sum
  logic [GATHER_POINTS-1:0][MAX_C-1:0][7:0] k_rows;

  always_comb begin
    for (int g = 0; g < GATHER_POINTS; g++) k_rows[g] = k_beat.valid[g] ? k_beat.row[g] : '0;
  end

  // Operands of the shared lanes
  logic [ROW_KEYS-1:0][MAX_H-1:0][WEIGHT_W-1:0] av_w;
  logic [ROW_KEYS-1:0][MAX_C-1:0][         7:0] av_v;

  always_comb begin
    for (int b = 0; b < ROW_KEYS; b++) begin
      av_v[b] = slot_used[b] ? v_beat.row[slot_g[b]] : '0;
      for (int h = 0; h < MAX_H; h++) av_w[b][h] = slot_used[b] ? wrow.weight[b*MAX_H+h] : '0;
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
      .i_qk_valid(qk_go),
      .i_qk_tag  (qk_tag),
      .i_q       (q_masked),
      .i_k       (k_rows),
      .o_qk_valid(mac_qk_valid),
      .o_qk_tag  (mac_qk_tag),
      .o_logit   (mac_logit),
      .i_av_valid(av_go),
      .i_av_first(av_first_r),
      .i_av_last (op_last),
      .i_w       (av_w),
      .i_v       (av_v),
      .o_av_valid(mac_av_valid),
      .o_acc     (mac_acc)
  );

  // Logits into groups of four keys
  logic      group_valid;
  sm_group_t group;

  ty_attn_pack u_pack (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(mac_qk_valid),
      .i_tag  (mac_qk_tag),
      .i_logit(mac_logit),
      .o_valid(group_valid),
      .o_group(group)
  );

  ty_attn_softmax #(
      .BIAS_EN(BIAS_EN)
  ) u_softmax (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (clear),
      .i_h_log2     (h_log2_r),
      .i_scale      (i_cfg.head_scale),
      .i_bias_on    (bias_on_r),
      .i_bias       (bias_table),
      .i_group_valid(group_valid),
      .i_group      (group),
      .o_group_pop  (group_pop),
      .o_wrow_valid (wrow_valid),
      .o_wrow       (wrow),
      .i_wrow_pop   (wrow_pop),
      .o_wsum_valid (wsum_valid),
      .o_wsum       (wsum_head),
      .i_wsum_pop   (wsum_pop),
      .o_done       (sm_done),
      .o_done_qidx  (sm_done_qidx)
  );

  // Value requests, one for each query whose weights are ready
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
      .i_valid(sm_done),
      // verilator lint_off PINCONNECTEMPTY
      // Room is reserved ahead by counts of rows or queries
      .o_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .i_data (sm_done_qidx),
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
    wsum_pipe_r[0] <= wsum_head.wsum;
    for (int i = 1; i < AV_LAT; i++) wsum_pipe_r[i] <= wsum_pipe_r[i-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) end_pipe_r <= '0;
    else end_pipe_r <= {end_pipe_r[AV_LAT-2:0], av_go && op_last};
  end

  // Finished queries, two at most, with room reserved by the last A.V op
  av_result_t result_in;
  av_result_t result;
  logic       result_valid;

  always_comb begin
    result_in.wsum = wsum_pipe_r[AV_LAT-1];
    for (int c = 0; c < MAX_C; c++) result_in.acc[c] = (c < (1 << c_log2_r)) ? mac_acc[c] : '0;
  end

  ty_fifo #(
      .DATA_W($bits(av_result_t)),
      .DEPTH (RESULT_QUERIES)
  ) u_result_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(mac_av_valid),
      // verilator lint_off PINCONNECTEMPTY
      // Room is reserved ahead by counts of rows or queries
      .o_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .i_data (result_in),
      .o_valid(result_valid),
      .i_ready(res_pop),
      .o_data (result),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy is not needed
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      res_used_r <= '0;
    end else begin
      res_used_r <= res_used_r + RES_CNT_W'(av_go && op_last) - RES_CNT_W'(res_pop);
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
    else o_evt_mac_busy <= (qk_go && k_count != '0) || (av_go && has_key);
  end

`ifndef SYNTHESIS
  a_qrow_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    qk_go |-> qrow.qidx == k_beat.qidx);
  a_k_rows_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    k_valid |-> ((k_beat.valid + 1'b1) & k_beat.valid) == '0);
  a_v_rows_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    v_valid |-> ((v_beat.valid + 1'b1) & v_beat.valid) == '0);
  a_value_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    av_go |-> v_beat.qidx == wsum_head.qidx);
  a_weight_row_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    av_go |-> (slot_used & ~wrow.key_valid) == '0);
  a_query_ends_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    av_go && wrow_pop |-> wrow.last == op_last);
  a_group_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    grp_used_r <= GRP_CNT_W'(GROUP_DEPTH));
  a_result_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    mac_av_valid == end_pipe_r[AV_LAT-1]);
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
