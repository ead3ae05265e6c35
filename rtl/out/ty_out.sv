// Output record writer

module ty_out
  import ty_pta_pkg::*;
  import ty_out_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_flush,
    input logic     i_start,
    // The writer reads only the shape, count, output base and output scale of the job
    // verilator lint_off UNUSEDSIGNAL
    input job_cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL

    input  logic      i_meta_valid,
    output logic      o_meta_ready,
    input  rec_meta_t i_meta,

    input  logic      i_res_valid,
    output logic      o_res_ready,
    input  attn_res_t i_res,

    output logic     o_wr_req_valid,
    input  logic     i_wr_req_ready,
    output wr_req_t  o_wr_req,
    output logic     o_wr_beat_valid,
    input  logic     i_wr_beat_ready,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_done,

    output logic o_done,
    output logic o_evt_query
);

  localparam int unsigned META_FIFO_DEPTH = 32;
  localparam int unsigned META_CNT_W = $clog2(META_FIFO_DEPTH + 1);
  localparam int unsigned VALUE_CNT_W = $clog2(VALUE_DEPTH + 1);
  localparam int unsigned LANE_IDX_W = $clog2(BF16_PER_BEAT);
  localparam int unsigned VALUE_BEAT_IDX_W = $clog2(MAX_C / BF16_PER_BEAT);

  // Job shape
  logic          [                 7:0]                channels;
  logic          [   RECORD_BEAT_W-1:0]                idx_beats;
  logic          [   RECORD_BEAT_W-1:0]                value_beats;
  logic          [   RECORD_BEAT_W-1:0]                record_beats;
  logic          [         SEL_CNT_W:0]                k_count;
  logic          [           MAX_H-1:0]                head_on;

  // Value input and conversion
  logic                                                res_take;
  logic          [  VALUE_CREDIT_W-1:0]                res_credit_r;
  logic          [VALUE_BEAT_IDX_W-1:0]                res_beat_r;
  logic          [VALUE_BEAT_IDX_W-1:0]                res_beat;
  logic                                                scale_sign_r;
  logic          [      FP32_EXP_W-1:0]                scale_exp_r;
  logic          [           SIG_W-1:0]                scale_sig_r;
  addr_t                                               out_addr_r;
  logic                                                abs_valid_r;
  beat_side_t                                          abs_side_r;
  lane_abs_t     [     VALUE_LANES-1:0]                abs_r;
  logic          [     VALUE_LANES-1:0]                abs_neg_r;
  logic                                                partial_valid_r;
  beat_side_t                                          partial_side_r;
  lane_partial_t [     VALUE_LANES-1:0]                partial_r;
  logic                                                split_valid_r;
  beat_side_t                                          split_side_r;
  lane_split_t   [     VALUE_LANES-1:0]                split_r;
  logic                                                product_valid_r;
  beat_side_t                                          product_side_r;
  lane_product_t [     VALUE_LANES-1:0]                product_r;
  logic                                                count_valid_r;
  beat_side_t                                          count_side_r;
  lane_count_t   [     VALUE_LANES-1:0]                count_r;
  logic                                                norm_valid_r;
  beat_side_t                                          norm_side_r;
  lane_norm_t    [     VALUE_LANES-1:0]                norm_r;
  logic                                                round_valid_r;
  value_beat_t                                         round_r;
  logic          [     VALUE_LANES-1:0][  SHIFT_W-1:0] lead_nxt;
  logic          [     VALUE_LANES-1:0][PRODUCT_W-1:0] partial_sum;
  logic          [     VALUE_LANES-1:0][PRODUCT_W-1:0] partial_carry;
  logic          [     VALUE_LANES-1:0][PRODUCT_W-1:0] fixed_sum;
  logic          [     VALUE_LANES-1:0][PRODUCT_W-1:0] fixed_carry;
  logic          [     VALUE_LANES-1:0][      LOW_W:0] low_nxt;
  beat_t                                               bf16_nxt;
  logic          [           EXP_W-1:0]                exponent_nxt     [VALUE_LANES];

  // Buffers
  logic                                                meta_ready;
  logic                                                meta_valid;
  rec_meta_t                                           meta;
  logic                                                meta_pop;
  logic          [      META_CNT_W-1:0]                meta_count;
  logic                                                value_push_ready;
  logic                                                value_valid;
  value_beat_t                                         value_head;
  logic                                                value_pop;
  logic          [     VALUE_CNT_W-1:0]                value_count;

  // Record sequencer
  logic                                                start_record;
  logic                                                record_active_r;
  logic          [   RECORD_BEAT_W-1:0]                beat_idx_r;
  logic                                                beat_load;
  logic                                                beat_final;
  wr_beat_t                                            beat_nxt;
  logic                                                req_valid_r;
  wr_req_t                                             req_r;
  logic                                                beat_valid_r;
  wr_beat_t                                            beat_r;

  // Completion
  logic                                                active_r;
  logic          [                15:0]                done_count_r;
  logic                                                done_r;
  logic                                                evt_query_r;

  assign channels = 8'(1) << i_cfg.c_log2;
  assign idx_beats = (i_cfg.k_log2_div8 == 2'd2) ? RECORD_BEAT_W'(2) : RECORD_BEAT_W'(1);
  assign value_beats  = (i_cfg.c_log2 > 3'd4) ? RECORD_BEAT_W'(1) << (i_cfg.c_log2 - 3'd4) : RECORD_BEAT_W'(1);
  assign record_beats = RECORD_BEAT_W'(1) + idx_beats + value_beats;
  assign k_count = (SEL_CNT_W + 1)'(k_of(i_cfg.k_log2_div8));
  assign head_on = MAX_H'((9'(1) << (9'(1) << i_cfg.h_log2)) - 9'(1));

  // Copy the output scale and base at the job start, because they feed every multiplier and the
  // address adder
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      scale_sign_r <= i_cfg.out_scale[31];
      scale_exp_r  <= i_cfg.out_scale[FP32_MANT_W+:FP32_EXP_W];
      scale_sig_r  <= {1'b1, i_cfg.out_scale[FP32_MANT_W-1:0]};
      out_addr_r   <= i_cfg.out_addr;
    end
  end

  // Take result beats only against room in the value buffer
  assign o_res_ready = (res_credit_r != '0);
  assign res_take    = i_res_valid && o_res_ready;
  assign res_beat    = i_res.first ? '0 : res_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      res_credit_r <= VALUE_CREDIT_W'(VALUE_DEPTH);
      res_beat_r   <= '0;
    end else begin
      res_credit_r <= res_credit_r - VALUE_CREDIT_W'(res_take) + VALUE_CREDIT_W'(value_pop);
      if (res_take) res_beat_r <= res_beat + 1'b1;
    end
  end

  // Stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      abs_valid_r     <= 1'b0;
      partial_valid_r <= 1'b0;
      split_valid_r   <= 1'b0;
      product_valid_r <= 1'b0;
      count_valid_r   <= 1'b0;
      norm_valid_r    <= 1'b0;
      round_valid_r   <= 1'b0;
    end else begin
      abs_valid_r     <= res_take;
      partial_valid_r <= abs_valid_r;
      split_valid_r   <= partial_valid_r;
      product_valid_r <= split_valid_r;
      count_valid_r   <= product_valid_r;
      norm_valid_r    <= count_valid_r;
      round_valid_r   <= norm_valid_r;
    end
  end

  // Multiply each magnitude by the scale significand, leaving the carries unresolved. A negative
  // input arrives as its ones' complement, so one more carry-save row adds the missing significand.
  always_comb begin
    for (int lane = 0; lane < VALUE_LANES; lane++) begin
      logic [PRODUCT_W-1:0] missing;
      {partial_carry[lane], partial_sum[lane]} = csa_multiply(abs_r[lane].mag, scale_sig_r);
      missing = abs_neg_r[lane] ? PRODUCT_W'(scale_sig_r) : '0;
      fixed_sum[lane] = partial_sum[lane] ^ partial_carry[lane] ^ missing;
      fixed_carry[lane] = ((partial_sum[lane] & partial_carry[lane]) | (partial_sum[lane] & missing)
          | (partial_carry[lane] & missing)) << 1;
    end
  end

  // Add the low halves of the carry-save rows
  always_comb begin
    for (int lane = 0; lane < VALUE_LANES; lane++) begin
      low_nxt[lane] = (LOW_W + 1)'(partial_r[lane].sum_row[LOW_W-1:0]) + (LOW_W + 1)'(partial_r[lane].carry_row[LOW_W-1:0]);
    end
  end

  // Leading zeros of each product
  always_comb begin
    for (int lane = 0; lane < VALUE_LANES; lane++) begin
      lead_nxt[lane] = SHIFT_W'(PRODUCT_W - 1);
      for (int bit_pos = 0; bit_pos < PRODUCT_W; bit_pos++) begin
        if (product_r[lane].exact[bit_pos]) lead_nxt[lane] = SHIFT_W'(PRODUCT_W - 1 - bit_pos);
      end
    end
  end

  // Round to nearest even and pack
  always_comb begin
    for (int lane = 0; lane < VALUE_LANES; lane++) begin
      logic [  BF16_MANT_W:0] mant;
      logic [BF16_MANT_W+1:0] mant_round;
      logic                   guard;
      logic                   sticky;
      logic                   round_up;
      logic [      EXP_W-1:0] exponent;

      mant = norm_r[lane].norm[PRODUCT_W-1-:BF16_MANT_W+1];
      guard = norm_r[lane].norm[PRODUCT_W-BF16_MANT_W-2];
      sticky = |norm_r[lane].norm[PRODUCT_W-BF16_MANT_W-3:0];
      round_up = guard && (sticky || mant[0]);
      mant_round = {1'b0, mant} + (BF16_MANT_W + 2)'(round_up);
      exponent = EXP_W'(scale_exp_r) + EXP_W'(EXP_OFFSET) - EXP_W'(norm_r[lane].lead) + EXP_W'(mant_round[BF16_MANT_W+1]);
      exponent_nxt[lane] = exponent;
      if (norm_r[lane].zero) begin
        bf16_nxt[lane*16+:16] = '0;
      end else if (mant_round[BF16_MANT_W+1]) begin
        bf16_nxt[lane*16+:16] = {norm_r[lane].sign, exponent[7:0], BF16_MANT_W'(0)};
      end else begin
        bf16_nxt[lane*16+:16] = {norm_r[lane].sign, exponent[7:0], mant_round[BF16_MANT_W-1:0]};
      end
    end
  end

  // Conversion pipeline, not reset. Each stage loads only behind its valid,
  // so the lanes hold between beats. The input stage takes the ones' complement of a negative
  // input, because a full negation is a carry chain straight behind the port.
  always_ff @(posedge i_clk) begin
    if (res_take) begin
      abs_side_r.first <= i_res.first;
      abs_side_r.last  <= i_res.last;
      abs_side_r.wsum  <= i_res.wsum;
      for (int lane = 0; lane < VALUE_LANES; lane++) begin
        logic signed [ACC_W-1:0] acc;
        logic                    beyond;
        acc    = i_res.acc[lane];
        beyond = (8'({res_beat, LANE_IDX_W'(lane)}) >= channels);
        abs_r[lane].sign <= acc[ACC_W-1] ^ scale_sign_r;
        abs_r[lane].zero <= (acc == '0) || beyond;
        abs_r[lane].mag  <= MAG_W'(acc ^ {ACC_W{acc[ACC_W-1]}});
        abs_neg_r[lane]  <= acc[ACC_W-1];
      end
    end

    if (abs_valid_r) begin
      partial_side_r <= abs_side_r;
      for (int lane = 0; lane < VALUE_LANES; lane++) begin
        partial_r[lane].sign <= abs_r[lane].sign;
        partial_r[lane].zero <= abs_r[lane].zero;
        partial_r[lane].sum_row <= fixed_sum[lane];
        partial_r[lane].carry_row <= fixed_carry[lane];
      end
    end

    // Resolve the carries in two halves, low half first
    if (partial_valid_r) begin
      split_side_r <= partial_side_r;
      for (int lane = 0; lane < VALUE_LANES; lane++) begin
        split_r[lane].sign       <= partial_r[lane].sign;
        split_r[lane].zero       <= partial_r[lane].zero;
        split_r[lane].low_carry  <= low_nxt[lane][LOW_W];
        split_r[lane].low        <= low_nxt[lane][LOW_W-1:0];
        split_r[lane].high_sum   <= partial_r[lane].sum_row[PRODUCT_W-1:LOW_W];
        split_r[lane].high_carry <= partial_r[lane].carry_row[PRODUCT_W-1:LOW_W];
      end
    end

    if (split_valid_r) begin
      product_side_r <= split_side_r;
      for (int lane = 0; lane < VALUE_LANES; lane++) begin
        product_r[lane].sign <= split_r[lane].sign;
        product_r[lane].zero <= split_r[lane].zero;
        product_r[lane].exact <= {
          split_r[lane].high_sum + split_r[lane].high_carry + HIGH_W'(split_r[lane].low_carry),
          split_r[lane].low
        };
      end
    end

    if (product_valid_r) begin
      count_side_r <= product_side_r;
      for (int lane = 0; lane < VALUE_LANES; lane++) begin
        count_r[lane].sign  <= product_r[lane].sign;
        count_r[lane].zero  <= product_r[lane].zero;
        count_r[lane].lead  <= lead_nxt[lane];
        count_r[lane].exact <= product_r[lane].exact;
      end
    end

    if (count_valid_r) begin
      norm_side_r <= count_side_r;
      for (int lane = 0; lane < VALUE_LANES; lane++) begin
        norm_r[lane].sign <= count_r[lane].sign;
        norm_r[lane].zero <= count_r[lane].zero;
        norm_r[lane].lead <= count_r[lane].lead;
        norm_r[lane].norm <= count_r[lane].exact << count_r[lane].lead;
      end
    end

    if (norm_valid_r) begin
      round_r.side <= norm_side_r;
      round_r.data <= bf16_nxt;
    end
  end

  // Converted beats wait for their record
  ty_fifo #(
      .DATA_W($bits(value_beat_t)),
      .DEPTH (VALUE_DEPTH)
  ) u_values (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(round_valid_r),
      .o_ready(value_push_ready),
      .i_data (round_r),
      .o_valid(value_valid),
      .i_ready(value_pop),
      .o_data (value_head),
      .o_count(value_count)
  );

  // Record headers and indices, deep enough for every query between the selector and here
  ty_fifo_ram #(
      .DATA_W($bits(rec_meta_t)),
      .DEPTH (META_FIFO_DEPTH)
  ) u_meta (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_meta_valid && o_meta_ready),
      .o_ready(meta_ready),
      .i_data (i_meta),
      .o_valid(meta_valid),
      .i_ready(meta_pop),
      .o_data (meta),
      .o_count(meta_count)
  );

  // Derive the ready from the registered count, because the FIFO gates its own ready with the reset
  assign o_meta_ready = (meta_count != META_CNT_W'(META_FIFO_DEPTH));

  // Start a record once its header and every value beat are buffered
  assign start_record = !record_active_r && !req_valid_r && meta_valid && (value_count >= VALUE_CNT_W'(value_beats));

  // Build the beat at the sequencer position
  always_comb begin
    int unsigned               idx_base;
    logic        [SEL_CNT_W:0] entry;

    entry         = '0;
    beat_nxt.strb = '1;
    beat_nxt.data = '0;
    beat_final    = (beat_idx_r == record_beats - 1'b1);
    beat_nxt.last = beat_final;
    idx_base      = (int'(beat_idx_r) - 1) * IDX_PER_BEAT;
    if (beat_idx_r == '0) begin
      beat_nxt.data[31:0]  = 32'(meta.qidx);
      beat_nxt.data[47:32] = 16'(meta.found);
      beat_nxt.data[55:48] = 8'(meta.n_sel);
      beat_nxt.data[63:56] = 8'(meta.flags);
      for (int head = 0; head < MAX_H; head++) begin
        beat_nxt.data[64+head*WSUM_W+:WSUM_W] = head_on[head] ? value_head.side.wsum[head] : '0;
      end
    end else if (beat_idx_r <= idx_beats) begin
      for (int slot = 0; slot < IDX_PER_BEAT; slot++) begin
        entry = (SEL_CNT_W + 1)'(idx_base + slot);
        beat_nxt.data[slot*POINT_IDX_W+:POINT_IDX_W] = (entry < k_count) ? meta.idx[entry[SEL_CNT_W-1:0]] : NO_POINT;
      end
    end else begin
      beat_nxt.data = value_head.data;
    end
  end

  assign beat_load = record_active_r && (!beat_valid_r || i_wr_beat_ready);
  assign value_pop = beat_load && (beat_idx_r > idx_beats);
  assign meta_pop  = beat_load && beat_final;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      record_active_r <= 1'b0;
      beat_idx_r      <= '0;
      req_valid_r     <= 1'b0;
      beat_valid_r    <= 1'b0;
    end else begin
      if (start_record) begin
        record_active_r <= 1'b1;
        beat_idx_r      <= '0;
        req_valid_r     <= 1'b1;
      end else if (i_wr_req_ready) begin
        req_valid_r <= 1'b0;
      end
      if (beat_load) begin
        beat_valid_r <= 1'b1;
        beat_idx_r   <= beat_idx_r + 1'b1;
        if (beat_final) record_active_r <= 1'b0;
      end else if (i_wr_beat_ready) begin
        beat_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_record) begin
      req_r.addr <= out_addr_r + (AXI_ADDR_W'(meta.qidx) << RECORD_SHIFT);
      req_r.len  <= AXI_LEN_W'(record_beats - 1'b1);
    end
    if (beat_load) beat_r <= beat_nxt;
  end

  assign o_wr_req_valid  = req_valid_r;
  assign o_wr_req        = req_r;
  assign o_wr_beat_valid = beat_valid_r;
  assign o_wr_beat       = beat_r;

  // Count record responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r     <= 1'b0;
      done_count_r <= '0;
      done_r       <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        active_r     <= (i_cfg.count != '0);
        done_count_r <= '0;
        done_r       <= (i_cfg.count == '0);
      end else if (active_r && i_wr_done) begin
        done_count_r <= done_count_r + 1'b1;
        if (done_count_r + 1'b1 == i_cfg.count) begin
          active_r <= 1'b0;
          done_r   <= 1'b1;
        end
      end
    end
  end

  // Report every record response, also those that arrive while the job is flushed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) evt_query_r <= 1'b0;
    else evt_query_r <= i_wr_done;
  end

  assign o_done      = done_r;
  assign o_evt_query = evt_query_r;

`ifndef SYNTHESIS
  a_meta_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_meta_valid && !o_meta_ready |=> i_meta_valid && $stable(
      i_meta
  ));
  a_res_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_res_valid && !o_res_ready |=> i_res_valid && $stable(
      i_res
  ));
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));
  a_beat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_wr_beat_valid && !i_wr_beat_ready |=> o_wr_beat_valid && $stable(
      o_wr_beat
  ));
  a_value_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) round_valid_r |-> value_push_ready);
  a_value_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    value_pop |-> value_valid && (value_head.side.last == (beat_final)));
  a_record_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) start_record |-> value_head.side.first);
  a_burst_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_wr_req_valid |-> o_wr_req.len < AXI_LEN_W'(WR_MAX_BEATS) && o_wr_req.addr[RECORD_SHIFT-1:0] == '0);
  for (genvar lane = 0; lane < VALUE_LANES; lane++) begin : g_lane_checks
    a_normalized :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      norm_valid_r && !norm_r[lane].zero |-> norm_r[lane].norm[PRODUCT_W-1]);
    a_exponent_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      norm_valid_r && !norm_r[lane].zero |-> exponent_nxt[lane] >= EXP_W'(1) && exponent_nxt[lane] <= EXP_W'(254));
  end
  a_meta_ready :
  assert property (@(posedge i_clk) i_rst_n |-> o_meta_ready == meta_ready);
  a_valid_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_wr_req_valid && !o_wr_beat_valid);
  a_meta_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_count <= META_CNT_W'(META_FIFO_DEPTH));
`endif

endmodule
