// Softmax pass 1: z = l s + b and the first key with the largest z

module ty_attn_sm_ref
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

    input  logic      i_group_valid,
    input  sm_group_t i_group,
    output logic      o_group_pop,

    output logic     o_row_valid,
    output sm_lrow_t o_row,
    input  logic     i_row_pop,

    output logic    o_ref_valid,
    output sm_ref_t o_ref,
    input  logic    i_ref_pop
);

  localparam int unsigned ZS_AT = 2 + FP_MUL_LAT;
  localparam int unsigned Z_AT = ZS_AT + (BIAS_EN ? FP_ADD_LAT : 0);
  localparam int unsigned CTL_DEPTH = Z_AT + 1;
  localparam int unsigned REF_W = $clog2(SM_QUERIES + 1);

  typedef struct packed {
    logic                first;
    logic                last;
    query_idx_t          qidx;
    logic [ROWS_W-1:0]   row;
    logic [SM_LANES-1:0] lane_ok;
  } ctl_t;

  // Issue, two rows a group
  logic                  half_r;
  logic                  first_r;
  logic     [ROWS_W-1:0] row_r;
  logic     [ REF_W-1:0] ref_used_r;
  logic                  lb_ready;
  logic                  issue;
  logic                  group_done;
  sm_lrow_t              row;
  ctl_t                  ctl;

  always_comb begin
    row.last = i_group.last && (half_r || i_group.count <= GROUP_CNT_W'(ROW_KEYS));
    for (int b = 0; b < ROW_KEYS; b++) begin
      row.key_valid[b] = GROUP_CNT_W'(ROW_KEYS * half_r + b) < i_group.count;
      row.off[b]       = BIAS_EN ? i_group.off[ROW_KEYS*half_r+b] : '0;
      for (int h = 0; h < MAX_H; h++) row.logit[b*MAX_H+h] = i_group.logit[ROW_KEYS*half_r+b][h];
    end
    ctl.first = first_r;
    ctl.last  = row.last;
    ctl.qidx  = i_group.qidx;
    ctl.row   = row_r;
    for (int l = 0; l < SM_LANES; l++) begin
      ctl.lane_ok[l] = row.key_valid[l/MAX_H] && ((l % MAX_H) < (1 << i_h_log2));
    end
  end

  assign group_done  = half_r || (i_group.count <= GROUP_CNT_W'(ROW_KEYS));
  assign issue       = i_group_valid && lb_ready && (!first_r || ref_used_r < REF_W'(SM_QUERIES));
  assign o_group_pop = issue && group_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      half_r  <= 1'b0;
      first_r <= 1'b1;
      row_r   <= '0;
    end else if (issue) begin
      half_r  <= !group_done;
      first_r <= row.last;
      row_r   <= row.last ? '0 : row_r + 1'b1;
    end
  end

  // Rows wait for pass 2 unchanged
  ty_fifo_2p #(
      .DATA_W($bits(sm_lrow_t)),
      .DEPTH (LOGIT_DEPTH)
  ) u_rows (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(issue),
      .o_ready(lb_ready),
      .i_data (row),
      .o_valid(o_row_valid),
      .i_ready(i_row_pop),
      .o_data (o_row),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy is not needed
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Control beside the lanes
  logic [CTL_DEPTH-1:0] valid_r;
  ctl_t                 ctl_r   [CTL_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[CTL_DEPTH-2:0], issue};
  end

  always_ff @(posedge i_clk) begin
    if (i_group_valid) ctl_r[0] <= ctl;
    for (int i = 1; i < CTL_DEPTH; i++) if (valid_r[i-1]) ctl_r[i] <= ctl_r[i-1];
  end

  // Logits, exact in FP32
  logit_t [SM_LANES-1:0] logit_r[Z_AT];
  fp32_t [SM_LANES-1:0] logit_fp_r;

  always_ff @(posedge i_clk) begin
    if (i_group_valid) logit_r[0] <= row.logit;
    for (int i = 1; i < Z_AT; i++) if (valid_r[i-1]) logit_r[i] <= logit_r[i-1];
    if (valid_r[0]) begin
      for (int l = 0; l < SM_LANES; l++) logit_fp_r[l] <= fp_from_int(DIFF_W'(logit_r[0][l]));
    end
  end

  // Scale, then the bias of the key
  fp32_t [SM_LANES-1:0] scaled;
  fp32_t [SM_LANES-1:0] z;
  logic  [SM_LANES-1:0] scaled_valid;
  logic  [SM_LANES-1:0] z_valid;
  fp32_t [SM_LANES-1:0] z_bias;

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
        .i_a    (logit_fp_r[l]),
        .i_b    (scale_r[l]),
        .o_valid(scaled_valid[l]),
        .o_p    (scaled[l])
    );
  end

  if (BIAS_EN) begin : g_bias
    logic  [ROW_KEYS-1:0][OFFSET_W-1:0] off_r;
    fp32_t [SM_LANES-1:0]               bias_r[Z_AT-1];

    always_ff @(posedge i_clk) begin
      if (i_group_valid) off_r <= row.off;
      if (valid_r[0]) begin
        for (int l = 0; l < SM_LANES; l++) begin
          bias_r[0][l] <= FP_ZERO;
          if (i_bias_on && off_r[l/MAX_H] < OFFSET_W'(OFFSETS)) begin
            bias_r[0][l] <= i_bias[off_r[l/MAX_H]][l%MAX_H];
          end
        end
      end
      for (int i = 1; i < Z_AT - 1; i++) if (valid_r[i]) bias_r[i] <= bias_r[i-1];
    end

    for (genvar l = 0; l < SM_LANES; l++) begin : g_add
      ty_fp_add u_add (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(valid_r[ZS_AT-1]),
          .i_a    (scaled[l]),
          .i_b    (bias_r[ZS_AT-2][l]),
          .o_valid(z_valid[l]),
          .o_s    (z[l])
      );
    end

    assign z_bias = bias_r[Z_AT-2];
  end else begin : g_no_bias
    assign z       = scaled;
    assign z_valid = scaled_valid;
    assign z_bias  = '0;
  end

  // Best of the two keys of each head in the row. This stage has no enable,
  // because the compare fills the cycle and its inputs hold already.
  logic   [MAX_H-1:0]       best_ok_r;
  logic   [MAX_H-1:0][31:0] best_key_r;
  logit_t [MAX_H-1:0]       best_logit_r;
  fp32_t  [MAX_H-1:0]       best_bias_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < MAX_H; h++) begin
      logic second;
      second = ctl_r[Z_AT-1].lane_ok[MAX_H+h] &&
          (!ctl_r[Z_AT-1].lane_ok[h] || fp_greater(z[MAX_H+h], z[h]));
      best_ok_r[h]    <= ctl_r[Z_AT-1].lane_ok[h] || ctl_r[Z_AT-1].lane_ok[MAX_H+h];
      best_key_r[h]   <= fp_order(second ? z[MAX_H+h] : z[h]);
      best_logit_r[h] <= second ? logit_r[Z_AT-1][MAX_H+h] : logit_r[Z_AT-1][h];
      best_bias_r[h]  <= second ? z_bias[MAX_H+h] : z_bias[h];
    end
  end

  // Running reference of the query; an earlier key wins a tie
  logic    [MAX_H-1:0]       run_ok_r;
  logic    [MAX_H-1:0][31:0] run_key_r;
  logit_t  [MAX_H-1:0]       run_logit_r;
  fp32_t   [MAX_H-1:0]       run_bias_r;
  logic    [MAX_H-1:0]       run_ok;
  logic    [MAX_H-1:0][31:0] run_key;
  logit_t  [MAX_H-1:0]       run_logit;
  fp32_t   [MAX_H-1:0]       run_bias;
  // verilator lint_off UNUSEDSIGNAL
  // Lane masks are not needed past the compare
  ctl_t                      tail;
  // verilator lint_on UNUSEDSIGNAL
  logic                      tail_valid;
  sm_ref_t                   result;

  assign tail = ctl_r[Z_AT];
  assign tail_valid = valid_r[Z_AT];

  always_comb begin
    for (int h = 0; h < MAX_H; h++) begin
      logic take;
      take = best_ok_r[h] && (tail.first || !run_ok_r[h] || best_key_r[h] > run_key_r[h]);
      run_ok[h]    = best_ok_r[h] || (!tail.first && run_ok_r[h]);
      run_key[h]   = take ? best_key_r[h] : run_key_r[h];
      run_logit[h] = take ? best_logit_r[h] : run_logit_r[h];
      run_bias[h]  = take ? best_bias_r[h] : run_bias_r[h];
    end
    result.qidx = tail.qidx;
    result.rows = tail.row + 1'b1;
    for (int h = 0; h < MAX_H; h++) begin
      result.logit[h] = run_ok[h] ? run_logit[h] : '0;
      result.bias[h]  = run_ok[h] ? run_bias[h] : FP_ZERO;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tail_valid) begin
      run_ok_r    <= run_ok;
      run_key_r   <= run_key;
      run_logit_r <= run_logit;
      run_bias_r  <= run_bias;
    end
  end

  // Per-query results, with room reserved when a query starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ref_used_r <= '0;
    end else begin
      ref_used_r <= ref_used_r + REF_W'(issue && first_r) - REF_W'(o_ref_valid && i_ref_pop);
    end
  end

  ty_fifo #(
      .DATA_W($bits(sm_ref_t)),
      .DEPTH (SM_QUERIES)
  ) u_refs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(tail_valid && tail.last),
      // verilator lint_off PINCONNECTEMPTY
      // Room is reserved ahead by counts of rows or queries
      .o_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .i_data (result),
      .o_valid(o_ref_valid),
      .i_ready(i_ref_pop),
      .o_data (o_ref),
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
  a_ref_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ref_used_r <= REF_W'(SM_QUERIES));
  // Lanes read the scaled and biased values only in the cycle they arrive
  a_scaled_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[ZS_AT-1] |-> &scaled_valid);
  a_z_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[Z_AT-1] |-> &z_valid);
  a_rows_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    issue |-> row_r < ROWS_W'(MAX_ROWS));
`endif

endmodule
