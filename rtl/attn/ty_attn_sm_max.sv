// Softmax pass 2: e = (l - l_r0) s + (b - b_r0) and its largest value

module ty_attn_sm_max
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
#(
    parameter bit BIAS_EN = 1'b1
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_flush,
    input logic  [        1:0]            i_h_log2,
    input fp32_t [  MAX_H-1:0]            i_scale,
    /* verilator lint_off UNUSEDSIGNAL */
    // Unused when BIAS_EN is 0
    input logic                           i_bias_on,
    input fp32_t [OFFSETS-1:0][MAX_H-1:0] i_bias,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic     i_row_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Offsets and biases are unused when BIAS_EN is 0
    input  sm_lrow_t i_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_row_pop,
    input  logic     i_ref_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Offsets and biases are unused when BIAS_EN is 0
    input  sm_ref_t  i_ref,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_ref_pop,

    output logic     o_row_valid,
    output sm_frow_t o_row,
    input  logic     i_row_pop,
    output logic     o_max_valid,
    output sm_head_t o_max,
    input  logic     i_max_pop
);

  localparam int unsigned DS_AT = 2 + FP_MUL_LAT;
  localparam int unsigned E_AT = DS_AT + (BIAS_EN ? FP_ADD_LAT : 0);
  localparam int unsigned KEY_AT = E_AT + 1;
  localparam int unsigned CTL_DEPTH = KEY_AT + 1;
  localparam int unsigned ROW_CNT_W = $clog2(EXPO_DEPTH + 1);
  localparam int unsigned QRY_CNT_W = $clog2(SM_QUERIES + 1);

  typedef struct packed {
    logic                first;
    logic                last;
    query_idx_t          qidx;
    logic [ROWS_W-1:0]   rows;
    logic [ROW_KEYS-1:0] key_valid;
    logic [SM_LANES-1:0] lane_ok;
  } ctl_t;

  // Issue, one row a cycle once the reference is known
  logic                 first_r;
  logic [ROW_CNT_W-1:0] rows_used_r;
  logic [QRY_CNT_W-1:0] max_used_r;
  logic                 issue;
  ctl_t                 ctl;

  assign issue = i_row_valid && i_ref_valid && rows_used_r < ROW_CNT_W'(EXPO_DEPTH)
      && (!first_r || max_used_r < QRY_CNT_W'(SM_QUERIES));
  assign o_row_pop = issue;
  assign o_ref_pop = issue && i_row.last;

  always_comb begin
    ctl.first     = first_r;
    ctl.last      = i_row.last;
    ctl.qidx      = i_ref.qidx;
    ctl.rows      = i_ref.rows;
    ctl.key_valid = i_row.key_valid;
    for (int l = 0; l < SM_LANES; l++) begin
      ctl.lane_ok[l] = i_row.key_valid[l/MAX_H] && ((l % MAX_H) < (1 << i_h_log2));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) first_r <= 1'b1;
    else if (issue) first_r <= i_row.last;
  end

  // Control beside the lanes
  logic [CTL_DEPTH-1:0] valid_r;
  ctl_t                 ctl_r   [CTL_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[CTL_DEPTH-2:0], issue};
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid) ctl_r[0] <= ctl;
    for (int i = 1; i < CTL_DEPTH; i++) if (valid_r[i-1]) ctl_r[i] <= ctl_r[i-1];
  end

  // Exact logit difference, then FP32
  logic signed [SM_LANES-1:0][DIFF_W-1:0] diff_r;
  fp32_t       [SM_LANES-1:0]             diff_fp_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < SM_LANES; l++) begin
      if (i_row_valid) diff_r[l] <= DIFF_W'(i_row.logit[l]) - DIFF_W'(i_ref.logit[l%MAX_H]);
      if (valid_r[0]) diff_fp_r[l] <= fp_from_int(diff_r[l]);
    end
  end

  // Scale, then the bias difference
  fp32_t [SM_LANES-1:0] scaled;
  fp32_t [SM_LANES-1:0] e;
  logic  [SM_LANES-1:0] scaled_valid;
  logic  [SM_LANES-1:0] e_valid;

  // Copy the head scales per lane and keep the copies, which synthesis would
  // join. The scales are fixed for a job and settle before its first logits.
  (* keep *)
  fp32_t [SM_LANES-1:0] scale_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < SM_LANES; l++) scale_r[l] <= i_scale[l%MAX_H];
  end

  for (genvar l = 0; l < SM_LANES; l++) begin : g_scale
    ty_fp_mul u_mul (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[1]),
        .i_a    (diff_fp_r[l]),
        .i_b    (scale_r[l]),
        .o_valid(scaled_valid[l]),
        .o_p    (scaled[l])
    );
  end

  if (BIAS_EN) begin : g_bias
    logic  [ROW_KEYS-1:0][OFFSET_W-1:0] off_r;
    fp32_t [   MAX_H-1:0]               ref_bias_r;
    fp32_t [SM_LANES-1:0]               key_bias_r;
    // Kept, so that the two keys of a head do not share one flop
    (* keep *)
    fp32_t [SM_LANES-1:0]               neg_ref_r;
    fp32_t [SM_LANES-1:0]               bias_diff;
    logic  [SM_LANES-1:0]               bias_diff_valid;

    always_ff @(posedge i_clk) begin
      if (i_row_valid) begin
        off_r      <= i_row.off;
        ref_bias_r <= i_ref.bias;
      end
      if (valid_r[0]) begin
        for (int l = 0; l < SM_LANES; l++) begin
          key_bias_r[l] <= FP_ZERO;
          if (i_bias_on && off_r[l/MAX_H] < OFFSET_W'(OFFSETS)) begin
            key_bias_r[l] <= i_bias[off_r[l/MAX_H]][l%MAX_H];
          end
          neg_ref_r[l] <= {~ref_bias_r[l%MAX_H][31], ref_bias_r[l%MAX_H][30:0]};
        end
      end
    end

    for (genvar l = 0; l < SM_LANES; l++) begin : g_diff
      ty_fp_add u_diff (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(valid_r[1]),
          .i_a    (key_bias_r[l]),
          .i_b    (neg_ref_r[l]),
          .o_valid(bias_diff_valid[l]),
          .o_s    (bias_diff[l])
      );

      ty_fp_add u_sum (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(valid_r[DS_AT-1]),
          .i_a    (scaled[l]),
          .i_b    (bias_diff[l]),
          .o_valid(e_valid[l]),
          .o_s    (e[l])
      );
    end

`ifndef SYNTHESIS
    a_bias_diff_arrived :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[DS_AT-1] |-> &bias_diff_valid);
`endif
  end else begin : g_no_bias
    assign e       = scaled;
    assign e_valid = scaled_valid;
  end

  // Rows of e for pass 3
  sm_frow_t row_out;

  always_comb begin
    row_out.last      = ctl_r[E_AT-1].last;
    row_out.key_valid = ctl_r[E_AT-1].key_valid;
    row_out.value     = e;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rows_used_r <= '0;
    end else begin
      rows_used_r <= rows_used_r + ROW_CNT_W'(issue) - ROW_CNT_W'(o_row_valid && i_row_pop);
    end
  end

  ty_fifo_2p #(
      .DATA_W($bits(sm_frow_t)),
      .DEPTH (EXPO_DEPTH)
  ) u_rows (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(valid_r[E_AT-1]),
      // verilator lint_off PINCONNECTEMPTY
      // Room is reserved ahead by counts of rows or queries
      .o_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .i_data (row_out),
      .o_valid(o_row_valid),
      .i_ready(i_row_pop),
      .o_data (o_row),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy is not needed
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Order keys of e, in a stage of their own so the compare below starts
  // from flops. These stages have no enable, because their inputs hold
  // already.
  logic [SM_LANES-1:0][31:0] e_key_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < SM_LANES; l++) e_key_r[l] <= fp_order(e[l]);
  end

  // Largest e of each head
  logic [MAX_H-1:0]       best_ok_r;
  logic [MAX_H-1:0][31:0] best_key_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < MAX_H; h++) begin
      logic second;
      second = ctl_r[KEY_AT-1].lane_ok[MAX_H+h] &&
          (!ctl_r[KEY_AT-1].lane_ok[h] || e_key_r[MAX_H+h] > e_key_r[h]);
      best_ok_r[h]  <= ctl_r[KEY_AT-1].lane_ok[h] || ctl_r[KEY_AT-1].lane_ok[MAX_H+h];
      best_key_r[h] <= second ? e_key_r[MAX_H+h] : e_key_r[h];
    end
  end

  logic     [MAX_H-1:0]       run_ok_r;
  logic     [MAX_H-1:0][31:0] run_key_r;
  logic     [MAX_H-1:0]       run_ok;
  logic     [MAX_H-1:0][31:0] run_key;
  logic                       max_signs_ok;
  // verilator lint_off UNUSEDSIGNAL
  // Lane masks are not needed past the compare
  ctl_t                       tail;
  // verilator lint_on UNUSEDSIGNAL
  logic                       tail_valid;
  sm_head_t                   result;

  assign tail = ctl_r[KEY_AT];
  assign tail_valid = valid_r[KEY_AT];

  always_comb begin
    for (int h = 0; h < MAX_H; h++) begin
      logic take;
      take = best_ok_r[h] && (tail.first || !run_ok_r[h] || best_key_r[h] > run_key_r[h]);
      run_ok[h] = best_ok_r[h] || (!tail.first && run_ok_r[h]);
      run_key[h] = take ? best_key_r[h] : run_key_r[h];
    end
    max_signs_ok = 1'b1;
    for (int h = 0; h < MAX_H; h++) begin
      if (run_ok[h] && !run_key[h][31]) max_signs_ok = 1'b0;
    end
    result.qidx = tail.qidx;
    result.rows = tail.rows;
    for (int h = 0; h < MAX_H; h++) begin
      // Undo the order mapping; e of the reference is 0, so m is never negative
      result.value[h] = run_ok[h] ? {1'b0, run_key[h][30:0]} : FP_ZERO;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tail_valid) begin
      run_ok_r  <= run_ok;
      run_key_r <= run_key;
    end
  end

  // Per-query maxima, with room reserved when a query starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      max_used_r <= '0;
    end else begin
      max_used_r <= max_used_r + QRY_CNT_W'(issue && first_r) - QRY_CNT_W'(o_max_valid && i_max_pop);
    end
  end

  // Each maximum reaches its queue as the last row of its query becomes
  // readable, because pass 3 takes the rows of a query back to back. The
  // order-key stage and the compares make it trail the last row by two
  // cycles.
  ty_fifo #(
      .DATA_W($bits(sm_head_t)),
      .DEPTH (SM_QUERIES)
  ) u_maxima (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(tail_valid && tail.last),
      // verilator lint_off PINCONNECTEMPTY
      // Room is reserved ahead by counts of rows or queries
      .o_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .i_data (result),
      .o_valid(o_max_valid),
      .i_ready(i_max_pop),
      .o_data (o_max),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy is not needed
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

`ifndef SYNTHESIS
  // The lane copies of the scales have settled before a row reaches a multiplier
  fp32_t [SM_LANES-1:0] scale_now;

  always_comb begin
    for (int l = 0; l < SM_LANES; l++) scale_now[l] = i_scale[l%MAX_H];
  end

  a_scale_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    valid_r[1] |-> scale_r == scale_now);
  a_max_non_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    tail_valid && tail.last |-> max_signs_ok);
  // Lanes read the scaled and final values only in the cycle they arrive
  a_scaled_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[DS_AT-1] |-> &scaled_valid);
  a_e_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[E_AT-1] |-> &e_valid);
  a_row_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    rows_used_r <= ROW_CNT_W'(EXPO_DEPTH));
  // The scaled difference and the bias difference meet at the last adder
  a_equal_latency :
  assert property (@(posedge i_clk) FP_MUL_LAT == FP_ADD_LAT);
  // The maximum reaches its queue exactly when the last row can be read
  a_max_after_rows :
  assert property (@(posedge i_clk) ROW_QUEUE_LAT == 3);
`endif

endmodule
