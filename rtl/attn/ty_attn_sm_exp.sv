// Softmax pass 3: p = exp(e - m), the sum of each head and its reciprocal

module ty_attn_sm_exp
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_flush,
    input logic [1:0] i_h_log2,

    input  logic     i_row_valid,
    input  sm_frow_t i_row,
    output logic     o_row_pop,
    input  logic     i_max_valid,
    input  sm_head_t i_max,
    output logic     o_max_pop,

    output logic     o_row_valid,
    output sm_frow_t o_row,
    input  logic     i_row_pop,
    output logic     o_recip_valid,
    output sm_head_t o_recip,
    input  logic     i_recip_pop
);

  localparam int unsigned A_AT = 1 + FP_ADD_LAT;
  localparam int unsigned P_AT = A_AT + FP_EXP_LAT;
  localparam int unsigned SUM_AT = P_AT + FP_ADD_LAT;
  localparam int unsigned ACC_AT = SUM_AT + FP_ADD_LAT;
  localparam int unsigned CTL_DEPTH = ACC_AT;
  localparam int unsigned FOLD_LEVELS = 2;
  localparam int unsigned FOLD_LAT = 1 + FOLD_LEVELS * FP_ADD_LAT + FP_RECIP_LAT;
  localparam int unsigned ROW_CNT_W = $clog2(PROB_DEPTH + 1);
  localparam int unsigned QRY_CNT_W = $clog2(SM_QUERIES + 1);
  localparam int unsigned PARTIALS = FP_ADD_LAT;

  typedef struct packed {
    logic                last;
    query_idx_t          qidx;
    logic [ROWS_W-1:0]   rows;
    logic                chain;
    logic [ROW_KEYS-1:0] key_valid;
    logic [SM_LANES-1:0] lane_ok;
  } ctl_t;

  // A query issues its rows back to back, so each head's running sums see
  // a fixed spacing. It starts only with room for all of its rows.
  logic                 active_r;
  logic [   ROWS_W-1:0] row_r;
  logic [ROW_CNT_W-1:0] rows_used_r;
  logic [QRY_CNT_W-1:0] recip_used_r;
  logic                 start;
  logic                 issue;
  ctl_t                 ctl;

  assign start = !active_r && i_max_valid && i_row_valid
      && (7'(rows_used_r) + 7'(i_max.rows) <= 7'(PROB_DEPTH))
      && recip_used_r < QRY_CNT_W'(SM_QUERIES);
  assign issue = start || active_r;
  assign o_row_pop = issue;
  assign o_max_pop = issue && i_row.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r <= 1'b0;
      row_r    <= '0;
    end else if (issue) begin
      active_r <= !i_row.last;
      row_r    <= i_row.last ? '0 : row_r + 1'b1;
    end
  end

  always_comb begin
    ctl.last      = i_row.last;
    ctl.qidx      = i_max.qidx;
    ctl.rows      = i_max.rows;
    ctl.chain     = row_r >= ROWS_W'(PARTIALS);
    ctl.key_valid = i_row.key_valid;
    for (int l = 0; l < SM_LANES; l++) begin
      ctl.lane_ok[l] = i_row.key_valid[l/MAX_H] && ((l % MAX_H) < (1 << i_h_log2));
    end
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

  // Exp argument a = e - m, never positive
  fp32_t [SM_LANES-1:0] e_r;
  // Kept, so that the two keys of a head do not share one flop
  (* keep *)
  fp32_t [SM_LANES-1:0] neg_max_r;
  fp32_t [SM_LANES-1:0] arg;
  fp32_t [SM_LANES-1:0] prob;
  logic  [SM_LANES-1:0] arg_valid;
  logic  [SM_LANES-1:0] prob_valid;

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      // Give unused lanes an argument of -inf, so their exp is already 0
      for (int l = 0; l < SM_LANES; l++) begin
        e_r[l] <= ctl.lane_ok[l] ? i_row.value[l] : {1'b1, FP_INF[30:0]};
      end
      for (int l = 0; l < SM_LANES; l++) begin
        neg_max_r[l] <= {~i_max.value[l%MAX_H][31], i_max.value[l%MAX_H][30:0]};
      end
    end
  end

  for (genvar l = 0; l < SM_LANES; l++) begin : g_lane
    ty_fp_add u_arg (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[0]),
        .i_a    (e_r[l]),
        .i_b    (neg_max_r[l]),
        .o_valid(arg_valid[l]),
        .o_s    (arg[l])
    );

    ty_fp_exp u_exp (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[A_AT-1]),
        .i_a    (arg[l]),
        .o_valid(prob_valid[l]),
        .o_p    (prob[l])
    );
  end

  // Rows of p for pass 4
  sm_frow_t row_out;

  always_comb begin
    row_out.last      = ctl_r[P_AT-1].last;
    row_out.key_valid = ctl_r[P_AT-1].key_valid;
    row_out.value     = prob;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rows_used_r <= '0;
    end else begin
      rows_used_r <= rows_used_r + (start ? ROW_CNT_W'(i_max.rows) : '0)
          - ROW_CNT_W'(o_row_valid && i_row_pop);
    end
  end

  ty_fifo_2p #(
      .DATA_W($bits(sm_frow_t)),
      .DEPTH (PROB_DEPTH)
  ) u_rows (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(valid_r[P_AT-1]),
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

  // Sum of each head in a fixed order: the two keys of a row, then rows
  // r, r + 4, r + 8 and so on in four running sums, then the pairs of the
  // last four rows' partial sums, oldest pair first
  fp32_t [   MAX_H-1:0] row_sum;
  fp32_t [   MAX_H-1:0] run_in;
  fp32_t [   MAX_H-1:0] run_sum;
  fp32_t [   MAX_H-1:0] run_sum_r     [PARTIALS-1];
  fp32_t [   MAX_H-1:0] fold_a_r;
  fp32_t [   MAX_H-1:0] fold_b_r;
  fp32_t [   MAX_H-1:0] fold_c_r;
  fp32_t [   MAX_H-1:0] fold_d_r;
  fp32_t [   MAX_H-1:0] fold_ab;
  fp32_t [   MAX_H-1:0] fold_cd;
  fp32_t [   MAX_H-1:0] total;
  fp32_t [   MAX_H-1:0] recip;
  logic  [   MAX_H-1:0] row_sum_valid;
  logic  [   MAX_H-1:0] run_sum_valid;
  logic  [   MAX_H-1:0] fold_ab_valid;
  logic  [   MAX_H-1:0] fold_cd_valid;
  logic  [   MAX_H-1:0] total_valid;
  logic  [   MAX_H-1:0] recip_valid;
  logic                 fold_go;
  logic  [FOLD_LAT-1:0] fold_valid_r;
  // verilator lint_off UNUSEDSIGNAL
  // Each tap uses only some fields
  ctl_t                 sum_ctl;
  ctl_t                 end_ctl;
  // verilator lint_on UNUSEDSIGNAL
  logic                 end_ctl_valid;

  assign sum_ctl = ctl_r[SUM_AT-1];
  assign end_ctl = ctl_r[ACC_AT-1];
  assign end_ctl_valid = valid_r[ACC_AT-1];

  // Copy the running-sum select per head, beside the control delay line.
  // The copies are kept, because synthesis joins equal flops and one flop
  // driving every head's adder missed the clock.
  (* keep *)
  logic [MAX_H-1:0] chain_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[SUM_AT-2]) chain_r <= {MAX_H{ctl_r[SUM_AT-2].chain}};
  end

  always_comb begin
    for (int h = 0; h < MAX_H; h++) begin
      run_in[h] = chain_r[h] ? run_sum[h] : FP_ZERO;
    end
  end

  for (genvar h = 0; h < MAX_H; h++) begin : g_head
    ty_fp_add u_row (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[P_AT-1]),
        .i_a    (prob[h]),
        .i_b    (prob[MAX_H+h]),
        .o_valid(row_sum_valid[h]),
        .o_s    (row_sum[h])
    );

    ty_fp_add u_run (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[SUM_AT-1]),
        .i_a    (row_sum[h]),
        .i_b    (run_in[h]),
        .o_valid(run_sum_valid[h]),
        .o_s    (run_sum[h])
    );

    ty_fp_add u_fold_ab (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(fold_valid_r[0]),
        .i_a    (fold_a_r[h]),
        .i_b    (fold_b_r[h]),
        .o_valid(fold_ab_valid[h]),
        .o_s    (fold_ab[h])
    );

    ty_fp_add u_fold_cd (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(fold_valid_r[0]),
        .i_a    (fold_c_r[h]),
        .i_b    (fold_d_r[h]),
        .o_valid(fold_cd_valid[h]),
        .o_s    (fold_cd[h])
    );

    ty_fp_add u_fold (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(fold_valid_r[FP_ADD_LAT]),
        .i_a    (fold_ab[h]),
        .i_b    (fold_cd[h]),
        .o_valid(total_valid[h]),
        .o_s    (total[h])
    );

    ty_fp_recip u_recip (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(fold_valid_r[2*FP_ADD_LAT]),
        .i_x    (total[h]),
        .o_valid(recip_valid[h]),
        .o_r    (recip[h])
    );
  end

  // Take the four partial sums as the last row leaves the running adder.
  // Sums of rows the query does not have are zero.
  // Shift the partial sums only on rows, which is the same as every cycle
  // inside a query because its rows issue back to back.
  assign fold_go = end_ctl_valid && end_ctl.last;

  always_ff @(posedge i_clk) begin
    if (end_ctl_valid) begin
      run_sum_r[0] <= run_sum;
      for (int i = 1; i < PARTIALS - 1; i++) run_sum_r[i] <= run_sum_r[i-1];
    end
    if (fold_go) begin
      fold_a_r <= (end_ctl.rows >= ROWS_W'(4)) ? run_sum_r[2] : '0;
      fold_b_r <= (end_ctl.rows >= ROWS_W'(3)) ? run_sum_r[1] : '0;
      fold_c_r <= (end_ctl.rows >= ROWS_W'(2)) ? run_sum_r[0] : '0;
      fold_d_r <= run_sum;
    end
  end

  // Query tail through the folds and the reciprocal
  query_idx_t              fold_qidx_r[FOLD_LAT];
  logic       [ROWS_W-1:0] fold_rows_r[FOLD_LAT];
  sm_head_t                result;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fold_valid_r <= '0;
    end else begin
      fold_valid_r <= {fold_valid_r[FOLD_LAT-2:0], fold_go};
    end
  end

  always_ff @(posedge i_clk) begin
    if (fold_go) begin
      fold_qidx_r[0] <= end_ctl.qidx;
      fold_rows_r[0] <= end_ctl.rows;
    end
    for (int i = 1; i < FOLD_LAT; i++) begin
      if (fold_valid_r[i-1]) begin
        fold_qidx_r[i] <= fold_qidx_r[i-1];
        fold_rows_r[i] <= fold_rows_r[i-1];
      end
    end
  end

  always_comb begin
    result.qidx  = fold_qidx_r[FOLD_LAT-1];
    result.rows  = fold_rows_r[FOLD_LAT-1];
    result.value = recip;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      recip_used_r <= '0;
    end else begin
      recip_used_r <= recip_used_r + QRY_CNT_W'(start) - QRY_CNT_W'(o_recip_valid && i_recip_pop);
    end
  end

  ty_fifo #(
      .DATA_W($bits(sm_head_t)),
      .DEPTH (SM_QUERIES)
  ) u_recips (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(fold_valid_r[FOLD_LAT-1]),
      // verilator lint_off PINCONNECTEMPTY
      // Room is reserved ahead by counts of rows or queries
      .o_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .i_data (result),
      .o_valid(o_recip_valid),
      .i_ready(i_recip_pop),
      .o_data (o_recip),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy is not needed
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Exp arguments of used lanes are never positive
  logic arg_ok;

  always_comb begin
    arg_ok = 1'b1;
    for (int l = 0; l < SM_LANES; l++) begin
      if (ctl_r[A_AT-1].lane_ok[l] && !arg[l][31] && arg[l][30:0] != '0) arg_ok = 1'b0;
    end
  end

`ifndef SYNTHESIS
  a_exp_argument :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) valid_r[A_AT-1] |-> arg_ok);
  a_rows_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) active_r |-> i_row_valid);
  // Each adder, exp and reciprocal is read only in the cycle its result arrives
  a_arg_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[A_AT-1] |-> &arg_valid);
  a_prob_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[P_AT-1] |-> &prob_valid);
  a_row_sum_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[SUM_AT-1] |-> &row_sum_valid);
  a_run_sum_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_ctl_valid |-> &run_sum_valid);
  a_folds_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fold_valid_r[FP_ADD_LAT] |-> &fold_ab_valid && &fold_cd_valid);
  a_total_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fold_valid_r[2*FP_ADD_LAT] |-> &total_valid);
  a_recip_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fold_valid_r[FOLD_LAT-1] |-> &recip_valid);
  a_row_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    rows_used_r <= ROW_CNT_W'(PROB_DEPTH));
  // The fold takes exactly four running sums
  a_four_partials :
  assert property (@(posedge i_clk) PARTIALS == 4);
  a_chain_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    valid_r[SUM_AT-1] |-> chain_r == {MAX_H{sum_ctl.chain}});
`endif

endmodule
