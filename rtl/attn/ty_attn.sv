// Attention datapath

module ty_attn
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
#(
  parameter bit BIAS_EN = 1'b1
) (
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  logic       i_flush,
  input  logic       i_start,
  input  job_cfg_t   i_cfg,

  output logic       o_bias_req_valid,
  input  logic       i_bias_req_ready,
  output rd_req_t    o_bias_req,
  input  logic       i_bias_beat_valid,
  input  rd_beat_t   i_bias_beat,
  output logic       o_err_valid,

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

  output logic       o_res_valid,
  input  logic       i_res_ready,
  output attn_res_t  o_res,
  output logic       o_evt_mac_busy
);

  localparam int unsigned OUT_BEATS_W = 2;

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
  kv_beat_t k_beat;
  logic     v_valid;
  logic     v_pop;
  kv_beat_t v_beat;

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
    .o_count()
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
    .o_count()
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
    .o_count()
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

  // Softmax and slots
  phase_e [SM_SLOTS-1:0]                          phase;
  logic                                           lw_valid;
  logic [SM_SLOT_W-1:0]                           lw_slot;
  logic [GATHER_POINTS-1:0]                       lw_en;
  logic [GATHER_POINTS-1:0][KEY_IDX_W-1:0]        lw_pos;
  logic [GATHER_POINTS-1:0][OFFSET_W-1:0]         lw_off;
  logic signed [GATHER_POINTS-1:0][MAX_H-1:0][LOGIT_W-1:0] logits;
  logic                                           lw_done;
  logic [SEL_CNT_W-1:0]                           lw_count;
  logic [SM_SLOT_W-1:0]                           av_slot_r;
  logic [1:0][KEY_IDX_W-1:0]                      av_pos;
  logic [1:0][MAX_H-1:0][WEIGHT_W-1:0]            av_weight;
  logic [MAX_H-1:0][WSUM_W-1:0]                   av_wsum;
  logic                                           free_valid;

  ty_attn_softmax #(
    .BIAS_EN(BIAS_EN)
  ) u_softmax (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_flush    (clear),
    .i_h_log2   (h_log2_r),
    .i_scale    (i_cfg.head_scale),
    .i_bias_on  (bias_on_r),
    .i_bias     (bias_table),
    .i_lw_valid (lw_valid),
    .i_lw_slot  (lw_slot),
    .i_lw_en    (lw_en),
    .i_lw_pos   (lw_pos),
    .i_lw_off   (lw_off),
    .i_lw_logit (logits),
    .i_lw_done  (lw_done),
    .i_lw_count (lw_count),
    .i_wr_slot  (av_slot_r),
    .i_wr_pos   (av_pos),
    .o_wr_weight(av_weight),
    .o_wr_wsum  (av_wsum),
    .i_free_valid(free_valid),
    .i_free_slot(av_slot_r),
    .o_phase    (phase)
  );

  // Q.K issue
  logic                                    qk_go;
  logic                                    av_go;
  logic [SM_SLOT_W-1:0]                    qk_slot_r;
  logic [SEL_CNT_W-1:0]                    qk_count_r;
  logic [GATHER_POINTS-1:0][KEY_IDX_W-1:0] qk_pos;
  logic [SEL_CNT_W-1:0]                    qk_total;
  logic [MAX_C-1:0][7:0]                   q_masked;
  query_idx_t [SM_SLOTS-1:0]               qidx_r;

  always_comb begin
    logic [SEL_CNT_W-1:0] running;
    running = qk_count_r;
    for (int g = 0; g < GATHER_POINTS; g++) begin
      qk_pos[g] = KEY_IDX_W'(running);
      running   = running + SEL_CNT_W'(k_beat.valid[g]);
    end
    qk_total = running;
    for (int c = 0; c < MAX_C; c++) q_masked[c] = (c < (1 << c_log2_r)) ? qrow.q[c] : 8'd0;
  end

  assign qk_go    = k_valid && qrow_valid && bias_ready && (phase[qk_slot_r] == PH_FREE) && !av_go;
  assign k_pop    = qk_go;
  assign qrow_pop = qk_go && k_beat.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      qk_slot_r  <= '0;
      qk_count_r <= '0;
    end else if (qk_go) begin
      qk_count_r <= k_beat.last ? '0 : qk_total;
      if (k_beat.last) qk_slot_r <= (qk_slot_r == SM_SLOT_W'(SM_SLOTS - 1)) ? '0 : qk_slot_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (qk_go && k_beat.last) qidx_r[qk_slot_r] <= k_beat.qidx;
  end

  // Tags beside the MAC pipeline
  localparam int unsigned QK_LATENCY = 3;
  logic [QK_LATENCY-1:0]                                 tag_valid_r;
  logic [QK_LATENCY-1:0][SM_SLOT_W-1:0]                  tag_slot_r;
  logic [QK_LATENCY-1:0][GATHER_POINTS-1:0]              tag_en_r;
  logic [QK_LATENCY-1:0][GATHER_POINTS-1:0][KEY_IDX_W-1:0] tag_pos_r;
  logic [QK_LATENCY-1:0][GATHER_POINTS-1:0][OFFSET_W-1:0]  tag_off_r;
  logic [QK_LATENCY-1:0]                                 tag_done_r;
  logic [QK_LATENCY-1:0][SEL_CNT_W-1:0]                  tag_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[QK_LATENCY-2:0], qk_go};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_slot_r  <= {tag_slot_r[QK_LATENCY-2:0], qk_slot_r};
    tag_en_r    <= {tag_en_r[QK_LATENCY-2:0], k_beat.valid};
    tag_pos_r   <= {tag_pos_r[QK_LATENCY-2:0], qk_pos};
    tag_off_r   <= {tag_off_r[QK_LATENCY-2:0], k_beat.off};
    tag_done_r  <= {tag_done_r[QK_LATENCY-2:0], k_beat.last};
    tag_count_r <= {tag_count_r[QK_LATENCY-2:0], qk_total};
  end

  assign lw_valid = tag_valid_r[QK_LATENCY-1];
  assign lw_slot  = tag_slot_r[QK_LATENCY-1];
  assign lw_en    = tag_en_r[QK_LATENCY-1];
  assign lw_pos   = tag_pos_r[QK_LATENCY-1];
  assign lw_off   = tag_off_r[QK_LATENCY-1];
  assign lw_done  = tag_done_r[QK_LATENCY-1];
  assign lw_count = tag_count_r[QK_LATENCY-1];

  // Value requests, in slot order
  logic                 vreq_in_valid;
  logic                 vreq_in_ready;
  logic [SM_SLOT_W-1:0] vreq_slot_r;
  logic [SM_SLOT_W:0]   vreq_count_r;
  logic                 av_query_end;

  assign vreq_in_valid = (phase[vreq_slot_r] == PH_WEIGHT) && (vreq_count_r < (SM_SLOT_W + 1)'(SM_SLOTS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      vreq_slot_r  <= '0;
      vreq_count_r <= '0;
    end else begin
      if (vreq_in_valid && vreq_in_ready) begin
        vreq_slot_r <= (vreq_slot_r == SM_SLOT_W'(SM_SLOTS - 1)) ? '0 : vreq_slot_r + 1'b1;
      end
      vreq_count_r <= vreq_count_r + (SM_SLOT_W + 1)'(vreq_in_valid && vreq_in_ready)
          - (SM_SLOT_W + 1)'(av_query_end);
    end
  end

  ty_skid #(
    .DATA_W(QUERY_IDX_W)
  ) u_vreq_slice (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(clear),
    .i_valid(vreq_in_valid),
    .o_ready(vreq_in_ready),
    .i_data (qidx_r[vreq_slot_r]),
    .o_valid(o_vreq_valid),
    .i_ready(i_vreq_ready),
    .o_data (o_vreq_qidx)
  );

  // A.V issue, two rows a cycle from the head beat
  logic [GATHER_POINTS-1:0] v_used_r;
  logic [GATHER_POINTS-1:0] remaining;
  logic [GATHER_POINTS-1:0] taken;
  logic [1:0][1:0]          pick;
  logic [1:0]               pick_ok;
  logic [SEL_CNT_W-1:0]     av_key_r;
  logic                     av_first_r;
  logic                     beat_done;
  logic                     op_last;
  logic                     res_pending_r;
  logic                     out_busy_r;
  logic [MAX_H-1:0][WSUM_W-1:0] res_wsum_r;

  always_comb begin
    remaining = v_beat.valid & ~v_used_r;
    taken     = '0;
    pick      = '0;
    pick_ok   = '0;
    for (int g = 0; g < GATHER_POINTS; g++) begin
      if (remaining[g] && !pick_ok[0]) begin
        pick[0]    = 2'(g);
        pick_ok[0] = 1'b1;
        taken[g]   = 1'b1;
      end else if (remaining[g] && !pick_ok[1]) begin
        pick[1]    = 2'(g);
        pick_ok[1] = 1'b1;
        taken[g]   = 1'b1;
      end
    end
    beat_done = ((remaining & ~taken) == '0);
    op_last   = beat_done && v_beat.last;
    av_pos[0] = KEY_IDX_W'(av_key_r);
    av_pos[1] = KEY_IDX_W'(av_key_r + 1'b1);
  end

  assign av_go        = v_valid && (vreq_count_r != '0) && (phase[av_slot_r] == PH_WEIGHT)
      && !(op_last && (res_pending_r || out_busy_r));
  assign v_pop        = av_go && beat_done;
  assign av_query_end = av_go && op_last;
  assign free_valid   = av_query_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      v_used_r   <= '0;
      av_key_r   <= '0;
      av_first_r <= 1'b1;
      av_slot_r  <= '0;
    end else if (av_go) begin
      v_used_r   <= beat_done ? '0 : v_used_r | taken;
      av_key_r   <= op_last ? '0 : av_key_r + SEL_CNT_W'(pick_ok[0]) + SEL_CNT_W'(pick_ok[1]);
      av_first_r <= op_last;
      if (op_last) av_slot_r <= (av_slot_r == SM_SLOT_W'(SM_SLOTS - 1)) ? '0 : av_slot_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (av_query_end) res_wsum_r <= av_wsum;
  end

  // Operands of the shared lanes
  logic [1:0][MAX_C-1:0][WEIGHT_W-1:0] av_w;
  logic [1:0][MAX_C-1:0][7:0]          av_v;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      av_v[b] = v_beat.row[pick[b]];
      for (int c = 0; c < MAX_C; c++) begin
        av_w[b][c] = pick_ok[b] ? av_weight[b][c>>d_log2_r] : '0;
      end
    end
  end

  logic                               av_valid;
  logic signed [MAX_C-1:0][ACC_W-1:0] acc;

  ty_attn_mac u_mac (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_flush   (clear),
    .i_d_log2  (d_log2_r),
    .i_qk_valid(qk_go),
    .i_q       (q_masked),
    .i_k       (k_beat.row),
    .o_qk_valid(),
    .o_logit   (logits),
    .i_av_valid(av_go),
    .i_av_first(av_first_r),
    .i_av_last (op_last),
    .i_w       (av_w),
    .i_v       (av_v),
    .o_av_valid(av_valid),
    .o_acc     (acc)
  );

  // Result beats
  logic signed [MAX_C-1:0][ACC_W-1:0] out_acc_r;
  logic [MAX_H-1:0][WSUM_W-1:0]       out_wsum_r;
  logic [OUT_BEATS_W-1:0]             out_beat_r;
  logic [OUT_BEATS_W-1:0]             out_last_beat;
  logic                               out_ready;
  attn_res_t                          out_data;

  assign out_last_beat = (c_log2_r <= 3'd4) ? '0 : OUT_BEATS_W'((1 << (c_log2_r - 3'd4)) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      res_pending_r <= 1'b0;
      out_busy_r    <= 1'b0;
      out_beat_r    <= '0;
    end else begin
      if (av_query_end) res_pending_r <= 1'b1;
      if (av_valid) begin
        res_pending_r <= 1'b0;
        out_busy_r    <= 1'b1;
        out_beat_r    <= '0;
      end else if (out_busy_r && out_ready) begin
        out_beat_r <= out_beat_r + 1'b1;
        if (out_beat_r == out_last_beat) out_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (av_valid) begin
      for (int c = 0; c < MAX_C; c++) out_acc_r[c] <= (c < (1 << c_log2_r)) ? acc[c] : '0;
      out_wsum_r <= res_wsum_r;
    end
  end

  always_comb begin
    out_data.first = (out_beat_r == '0);
    out_data.last  = (out_beat_r == out_last_beat);
    out_data.wsum  = out_wsum_r;
    for (int i = 0; i < VALUE_LANES; i++) out_data.acc[i] = out_acc_r[VALUE_LANES*out_beat_r+i];
  end

  ty_skid #(
    .DATA_W($bits(attn_res_t))
  ) u_res_slice (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(clear),
    .i_valid(out_busy_r),
    .o_ready(out_ready),
    .i_data (out_data),
    .o_valid(o_res_valid),
    .i_ready(i_res_ready),
    .o_data (o_res)
  );

  // Lane activity
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_evt_mac_busy <= 1'b0;
    else o_evt_mac_busy <= qk_go || av_go;
  end

`ifndef SYNTHESIS
  a_qrow_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    qk_go |-> qrow.qidx == k_beat.qidx);
  a_vreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    o_vreq_valid && !i_vreq_ready |=> o_vreq_valid && $stable(o_vreq_qidx));
  a_res_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    o_res_valid && !i_res_ready |=> o_res_valid && $stable(o_res));
  a_value_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    av_go |-> v_beat.qidx == qidx_r[av_slot_r]);
  a_no_lost_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    av_valid |-> !out_busy_r);
`endif

endmodule
