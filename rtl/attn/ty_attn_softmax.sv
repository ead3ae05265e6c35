// Softmax engine and per-query logit store

module ty_attn_softmax
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
#(
  parameter bit BIAS_EN = 1'b1
) (
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  input  logic                                    i_flush,
  input  logic [1:0]                              i_h_log2,
  input  fp32_t [MAX_H-1:0]                       i_scale,
  input  logic                                    i_bias_on,
  input  fp32_t [OFFSETS-1:0][MAX_H-1:0]          i_bias,

  // Logits from Q.K
  input  logic                                    i_lw_valid,
  input  logic [SM_SLOT_W-1:0]                    i_lw_slot,
  input  logic [GATHER_POINTS-1:0]                i_lw_en,
  input  logic [GATHER_POINTS-1:0][KEY_IDX_W-1:0] i_lw_pos,
  input  logic [GATHER_POINTS-1:0][OFFSET_W-1:0]  i_lw_off,
  input  logic signed [GATHER_POINTS-1:0][MAX_H-1:0][LOGIT_W-1:0] i_lw_logit,
  input  logic                                    i_lw_done,
  input  logic [SEL_CNT_W-1:0]                    i_lw_count,

  // Weights to A.V
  input  logic [SM_SLOT_W-1:0]                    i_wr_slot,
  input  logic [1:0][KEY_IDX_W-1:0]               i_wr_pos,
  output logic [1:0][MAX_H-1:0][WEIGHT_W-1:0]     o_wr_weight,
  output logic [MAX_H-1:0][WSUM_W-1:0]            o_wr_wsum,
  input  logic                                    i_free_valid,
  input  logic [SM_SLOT_W-1:0]                    i_free_slot,

  output phase_e [SM_SLOTS-1:0]                   o_phase
);

  // Per-slot state
  phase_e [SM_SLOTS-1:0]                         phase_r;
  logic [SM_SLOTS-1:0][SEL_CNT_W-1:0]            count_r;
  logic [SM_SLOTS-1:0][MAX_K-1:0][OFFSET_W-1:0]  off_r;
  logic [SM_SLOTS-1:0][MAX_H-1:0][WSUM_W-1:0]    wsum_r;
  sm_row_t [SM_SLOTS-1:0][SM_ROWS-1:0]           store_r;

  // Engine sequence over one query
  typedef enum logic [2:0] {
    SQ_IDLE = 3'd0,
    SQ_REF  = 3'd1,
    SQ_MAX  = 3'd2,
    SQ_SUM  = 3'd3,
    SQ_WGT  = 3'd4
  } pass_e;

  localparam int unsigned LAT_REF = 6;
  localparam int unsigned LAT_MAX = 6;
  localparam int unsigned LAT_EXP = 11;
  localparam int unsigned LAT_SUM = LAT_EXP + 2 + 1 + 4 + 7 + 1;
  localparam int unsigned LAT_WGT = 4;
  localparam int unsigned CNT_W = 6;

  pass_e                   pass_r;
  pass_e                   pass_nxt;
  logic [SM_SLOT_W-1:0]    slot_r;
  logic [SM_ROW_W:0]       row_r;
  logic [CNT_W-1:0]        wait_r;
  logic                    issuing_r;
  logic [SM_ROW_W:0]       rows;
  logic [SEL_CNT_W-1:0]    count;
  logic                    pass_end;
  logic                    issue;

  assign count    = count_r[slot_r];
  assign rows     = (SM_ROW_W + 1)'((count + 1'b1) >> 1);
  assign issue    = issuing_r && (row_r < rows);
  assign pass_end = !issuing_r && (wait_r == '0) && (pass_r != SQ_IDLE);

  function automatic logic [CNT_W-1:0] latency(pass_e pass);
    case (pass)
      SQ_REF:  return CNT_W'(LAT_REF);
      SQ_MAX:  return CNT_W'(LAT_MAX);
      SQ_SUM:  return CNT_W'(LAT_SUM);
      default: return CNT_W'(LAT_WGT);
    endcase
  endfunction

  always_comb begin
    pass_nxt = pass_r;
    if (pass_r == SQ_IDLE) begin
      if (phase_r[slot_r] == PH_LOGITS) pass_nxt = (count == '0) ? SQ_IDLE : SQ_REF;
    end else if (pass_end) begin
      pass_nxt = (pass_r == SQ_WGT) ? SQ_IDLE : pass_e'(pass_r + 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pass_r    <= SQ_IDLE;
      slot_r    <= '0;
      row_r     <= '0;
      wait_r    <= '0;
      issuing_r <= 1'b0;
    end else begin
      pass_r <= pass_nxt;
      if (pass_nxt != pass_r && pass_nxt != SQ_IDLE) begin
        issuing_r <= 1'b1;
        row_r     <= '0;
      end else if (issuing_r) begin
        if (row_r + 1'b1 >= rows) begin
          issuing_r <= 1'b0;
          wait_r    <= latency(pass_r);
        end
        row_r <= row_r + 1'b1;
      end else if (wait_r != '0) begin
        wait_r <= wait_r - 1'b1;
      end
      if ((pass_r == SQ_WGT && pass_end) || (pass_r == SQ_IDLE && phase_r[slot_r] == PH_LOGITS
          && count == '0)) begin
        slot_r <= (slot_r == SM_SLOT_W'(SM_SLOTS - 1)) ? '0 : slot_r + 1'b1;
      end
    end
  end

  // Lane masks and operands of the issued row
  logic [SM_LANES-1:0] lane_ok;
  sm_row_t             row_data;
  logic [1:0][OFFSET_W-1:0] row_off;

  always_comb begin
    row_data = store_r[slot_r][row_r[SM_ROW_W-1:0]];
    for (int b = 0; b < 2; b++) row_off[b] = off_r[slot_r][2*row_r[SM_ROW_W-1:0]+b];
    for (int l = 0; l < SM_LANES; l++) begin
      lane_ok[l] = ((2 * row_r + (l / MAX_H)) < count) && ((l % MAX_H) < (1 << i_h_log2));
    end
  end

  function automatic fp32_t bias_of(logic [OFFSET_W-1:0] off, int unsigned head);
    if (!BIAS_EN || !i_bias_on || off >= OFFSET_W'(OFFSETS)) return FP_ZERO;
    return i_bias[off][head];
  endfunction

  // Control pipeline shared by the lanes
  localparam int unsigned CTRL_DEPTH = 32;
  logic [CTRL_DEPTH-1:0]                         ctl_valid_r;
  logic [CTRL_DEPTH-1:0][SM_ROW_W-1:0]           ctl_row_r;
  logic [CTRL_DEPTH-1:0][SM_LANES-1:0]           ctl_ok_r;
  logic [CTRL_DEPTH-1:0]                         ctl_first_r;
  logic [CTRL_DEPTH-1:0]                         ctl_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ctl_valid_r <= '0;
    end else begin
      ctl_valid_r <= {ctl_valid_r[CTRL_DEPTH-2:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_row_r   <= {ctl_row_r[CTRL_DEPTH-2:0], row_r[SM_ROW_W-1:0]};
    ctl_ok_r    <= {ctl_ok_r[CTRL_DEPTH-2:0], lane_ok};
    ctl_first_r <= {ctl_first_r[CTRL_DEPTH-2:0], row_r == '0};
    ctl_last_r  <= {ctl_last_r[CTRL_DEPTH-2:0], row_r + 1'b1 >= rows};
  end

  // Per-query results
  logic signed [MAX_H-1:0][LOGIT_W-1:0] ref_logit_r;
  fp32_t [MAX_H-1:0]                    ref_bias_r;
  fp32_t [MAX_H-1:0]                    max_r;
  fp32_t [MAX_H-1:0]                    recip_r;
  logic [MAX_H-1:0][WSUM_W-1:0]         wsum_acc_r;

  // Lanes
  fp32_t [SM_LANES-1:0] lane_in_a;
  fp32_t [SM_LANES-1:0] lane_in_b;
  fp32_t [SM_LANES-1:0] mul_out;
  fp32_t [SM_LANES-1:0] bias_in_a;
  fp32_t [SM_LANES-1:0] bias_in_b;
  fp32_t [SM_LANES-1:0] bias_out;
  fp32_t [SM_LANES-1:0] sum_in_a;
  fp32_t [SM_LANES-1:0] sum_in_b;
  fp32_t [SM_LANES-1:0] sum_out;
  fp32_t [SM_LANES-1:0] exp_out;
  fp32_t [SM_LANES-1:0] acc_in_a;
  fp32_t [SM_LANES-1:0] acc_in_b;
  fp32_t [SM_LANES-1:0] acc_out;
  fp32_t [SM_LANES-1:0] acc_last_r;
  fp32_t [SM_LANES-1:0] acc_prev_r;
  fp32_t [SM_LANES-1:0] acc_d1_r;
  fp32_t [SM_LANES-1:0] operand_r;
  fp32_t [SM_LANES-1:0] operand_b_r;
  fp32_t [SM_LANES-1:0] mul_d_r;

  // Stage 1 operands: the logit or its difference from the reference
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < SM_LANES; l++) begin
      logic signed [DIFF_W-1:0] value;
      value = DIFF_W'($signed(row_data[l][LOGIT_W-1:0]));
      if (pass_r == SQ_MAX) value = value - DIFF_W'(ref_logit_r[l%MAX_H]);
      operand_r[l] <= (pass_r == SQ_SUM || pass_r == SQ_WGT) ? row_data[l] : fp_from_int(value);
      operand_b_r[l] <= bias_of(row_off[l/MAX_H], l % MAX_H);
    end
  end

  for (genvar l = 0; l < SM_LANES; l++) begin : g_lane
    // Scale, then the reference bias difference in parallel
    assign lane_in_a[l] = operand_r[l];
    assign lane_in_b[l] = i_scale[l%MAX_H];

    ty_fp_mul u_mul (
      .i_clk(i_clk),
      .i_a  (lane_in_a[l]),
      .i_b  (lane_in_b[l]),
      .o_p  (mul_out[l])
    );

    assign bias_in_a[l] = (pass_r == SQ_SUM) ? operand_r[l] : operand_b_r[l];
    assign bias_in_b[l] = (pass_r == SQ_SUM) ? {~max_r[l%MAX_H][31], max_r[l%MAX_H][30:0]}
        : (pass_r == SQ_MAX) ? {~ref_bias_r[l%MAX_H][31], ref_bias_r[l%MAX_H][30:0]} : FP_ZERO;

    ty_fp_add u_bias_add (
      .i_clk(i_clk),
      .i_a  (bias_in_a[l]),
      .i_b  (bias_in_b[l]),
      .o_s  (bias_out[l])
    );

    // Sum of the scaled term and the bias term
    assign sum_in_a[l] = mul_out[l];
    assign sum_in_b[l] = (pass_r == SQ_REF) ? delayed_bias[l] : bias_out[l];

    ty_fp_add u_sum_add (
      .i_clk(i_clk),
      .i_a  (sum_in_a[l]),
      .i_b  (sum_in_b[l]),
      .o_s  (sum_out[l])
    );

    // Exp of the argument, which leaves the bias adder at stage 3
    ty_fp_exp u_exp (
      .i_clk(i_clk),
      .i_a  (bias_out[l]),
      .o_p  (exp_out[l])
    );

    // Two running sums a lane, by row parity
    assign acc_in_a[l] = ctl_ok_r[LAT_EXP][l] ? exp_out[l] : FP_ZERO;
    assign acc_in_b[l] = (ctl_row_r[LAT_EXP] < 2) ? FP_ZERO : acc_out[l];

    ty_fp_add u_acc_add (
      .i_clk(i_clk),
      .i_a  (acc_in_a[l]),
      .i_b  (acc_in_b[l]),
      .o_s  (acc_out[l])
    );
  end

  // The reference pass adds the bias of the key, not a difference
  fp32_t [SM_LANES-1:0] delayed_bias;
  fp32_t [SM_LANES-1:0] bias_d1_r;

  always_ff @(posedge i_clk) begin
    bias_d1_r <= operand_b_r;
    mul_d_r   <= bias_d1_r;
    acc_d1_r  <= acc_out;
  end

  assign delayed_bias = mul_d_r;

  // Reference: first key with the largest z
  logic [SM_LANES-1:0]                         best_ok_r;
  logic [SM_LANES-1:0][31:0]                   best_key_r;
  logic [SM_LANES-1:0][LOGIT_W-1:0]            best_logit_r;
  logic [SM_LANES-1:0][OFFSET_W-1:0]           best_off_r;
  logic [SM_LANES-1:0][KEY_IDX_W-1:0]          best_pos_r;
  logic [SM_LANES-1:0][LOGIT_W-1:0]            logit_d_r [LAT_REF];
  logic [SM_LANES-1:0][OFFSET_W-1:0]           off_d_r [LAT_REF];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < SM_LANES; l++) begin
      logit_d_r[0][l] <= row_data[l][LOGIT_W-1:0];
      off_d_r[0][l]   <= row_off[l/MAX_H];
    end
    for (int i = 1; i < LAT_REF; i++) begin
      logit_d_r[i] <= logit_d_r[i-1];
      off_d_r[i]   <= off_d_r[i-1];
    end
  end

  // z leaves the sum adder five cycles after issue
  localparam int unsigned Z_AT = 4;

  always_ff @(posedge i_clk) begin
    if (pass_r == SQ_REF && ctl_valid_r[Z_AT]) begin
      for (int l = 0; l < SM_LANES; l++) begin
        logic take;
        take = ctl_ok_r[Z_AT][l] && (ctl_first_r[Z_AT] || !best_ok_r[l]
            || fp_order(sum_out[l]) > best_key_r[l]);
        if (ctl_first_r[Z_AT]) best_ok_r[l] <= ctl_ok_r[Z_AT][l];
        else if (ctl_ok_r[Z_AT][l]) best_ok_r[l] <= 1'b1;
        if (take) begin
          best_key_r[l]   <= fp_order(sum_out[l]);
          best_logit_r[l] <= logit_d_r[Z_AT][l];
          best_off_r[l]   <= off_d_r[Z_AT][l];
          best_pos_r[l]   <= KEY_IDX_W'(2 * ctl_row_r[Z_AT] + l / MAX_H);
        end
      end
    end
  end

  // e leaves the sum adder at the same stage as z
  logic [SM_LANES-1:0][31:0] max_key_r;

  always_ff @(posedge i_clk) begin
    if (pass_r == SQ_MAX && ctl_valid_r[Z_AT]) begin
      for (int l = 0; l < SM_LANES; l++) begin
        if (ctl_ok_r[Z_AT][l] && (ctl_first_r[Z_AT] || fp_order(sum_out[l]) > max_key_r[l]))
          max_key_r[l] <= fp_order(sum_out[l]);
        else if (ctl_first_r[Z_AT]) max_key_r[l] <= 32'h8000_0000;
      end
    end
  end

  // Final partial sums of each lane
  localparam int unsigned ACC_AT = LAT_EXP + 2;

  always_ff @(posedge i_clk) begin
    if (pass_r == SQ_SUM && ctl_valid_r[ACC_AT] && ctl_last_r[ACC_AT]) begin
      acc_last_r <= acc_out;
      acc_prev_r <= (ctl_row_r[ACC_AT] == '0) ? {SM_LANES{FP_ZERO}} : acc_d1_r;
    end
  end

  // Fold the four partial sums of a head, then take its reciprocal
  fp32_t [SM_LANES-1:0] fold1;
  fp32_t [MAX_H-1:0]    fold2;
  fp32_t [MAX_H-1:0]    recip_out;

  for (genvar l = 0; l < SM_LANES; l++) begin : g_fold1
    ty_fp_add u_fold1 (
      .i_clk(i_clk),
      .i_a  (acc_last_r[l]),
      .i_b  (acc_prev_r[l]),
      .o_s  (fold1[l])
    );
  end

  for (genvar h = 0; h < MAX_H; h++) begin : g_fold2
    ty_fp_add u_fold2 (
      .i_clk(i_clk),
      .i_a  (fold1[h]),
      .i_b  (fold1[h+MAX_H]),
      .o_s  (fold2[h])
    );

    ty_fp_recip u_recip (
      .i_clk(i_clk),
      .i_x  (fold2[h]),
      .o_r  (recip_out[h])
    );
  end

  // Weight: p R 2^16 rounded once, saturated
  logic [SM_LANES-1:0][47:0]   wprod_r;
  logic [SM_LANES-1:0][8:0]    wshift_r;
  logic [SM_LANES-1:0]         wzero_r;
  logic [SM_LANES-1:0][WEIGHT_W-1:0] weight_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < SM_LANES; l++) begin
      fp32_t p;
      fp32_t r;
      p = operand_r[l];
      r = recip_r[l%MAX_H];
      wprod_r[l]  <= 48'({1'b1, p[22:0]}) * 48'({1'b1, r[22:0]});
      wshift_r[l] <= 9'd284 - 9'(p[30:23]) - 9'(r[30:23]);
      wzero_r[l]  <= (p[30:23] == '0) || !ctl_ok_r[0][l];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < SM_LANES; l++) begin
      logic [48:0] kept;
      logic        sticky;
      logic [17:0] rounded;
      if (wzero_r[l] || wshift_r[l] > 9'd50) begin
        weight_r[l] <= '0;
      end else begin
        kept    = {1'b0, wprod_r[l]} >> (wshift_r[l] - 1'b1);
        sticky  = (wprod_r[l] & ((48'(1) << (wshift_r[l] - 1'b1)) - 1'b1)) != '0;
        rounded = 18'(kept >> 1) + 18'(kept[0] && (sticky || kept[1]));
        weight_r[l] <= (rounded > 18'hffff) ? 16'hffff : rounded[15:0];
      end
    end
  end

  // Write back e, p and w in place
  logic                write_en;
  logic [SM_ROW_W-1:0] write_row;
  sm_row_t             write_data;

  always_comb begin
    write_en   = 1'b0;
    write_row  = '0;
    write_data = '0;
    case (pass_r)
      SQ_MAX: begin
        write_en   = ctl_valid_r[Z_AT];
        write_row  = ctl_row_r[Z_AT];
        write_data = sum_out;
      end
      SQ_SUM: begin
        write_en  = ctl_valid_r[LAT_EXP];
        write_row = ctl_row_r[LAT_EXP];
        for (int l = 0; l < SM_LANES; l++) write_data[l] = acc_in_a[l];
      end
      SQ_WGT: begin
        write_en  = ctl_valid_r[2];
        write_row = ctl_row_r[2];
        for (int l = 0; l < SM_LANES; l++) write_data[l] = 32'(weight_r[l]);
      end
      default: ;
    endcase
  end

  // Per-query results at the end of each pass
  always_ff @(posedge i_clk) begin
    if (pass_end && pass_r == SQ_REF) begin
      for (int h = 0; h < MAX_H; h++) begin
        logic second;
        second = best_ok_r[h+MAX_H] && (!best_ok_r[h] || best_key_r[h+MAX_H] > best_key_r[h]
            || (best_key_r[h+MAX_H] == best_key_r[h] && best_pos_r[h+MAX_H] < best_pos_r[h]));
        ref_logit_r[h] <= second ? best_logit_r[h+MAX_H] : best_logit_r[h];
        ref_bias_r[h]  <= bias_of(second ? best_off_r[h+MAX_H] : best_off_r[h], h);
      end
    end
    if (pass_end && pass_r == SQ_MAX) begin
      for (int h = 0; h < MAX_H; h++) begin
        logic [31:0] key;
        key = (max_key_r[h+MAX_H] > max_key_r[h]) ? max_key_r[h+MAX_H] : max_key_r[h];
        max_r[h] <= key[31] ? {1'b0, key[30:0]} : ~key;
      end
    end
    if (pass_end && pass_r == SQ_SUM) recip_r <= recip_out;
  end

  // Weight sums
  always_ff @(posedge i_clk) begin
    if (pass_r == SQ_WGT && ctl_valid_r[2]) begin
      for (int h = 0; h < MAX_H; h++) begin
        wsum_acc_r[h] <= (ctl_first_r[2] ? '0 : wsum_acc_r[h]) + WSUM_W'(weight_r[h])
            + WSUM_W'(weight_r[h+MAX_H]);
      end
    end
  end

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r <= {SM_SLOTS{PH_FREE}};
    end else begin
      if (i_lw_valid && i_lw_done) phase_r[i_lw_slot] <= PH_LOGITS;
      if (pass_r == SQ_IDLE && phase_r[slot_r] == PH_LOGITS && count == '0)
        phase_r[slot_r] <= PH_WEIGHT;
      if (pass_r == SQ_WGT && pass_end) phase_r[slot_r] <= PH_WEIGHT;
      if (i_free_valid) phase_r[i_free_slot] <= PH_FREE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lw_valid && i_lw_done) count_r[i_lw_slot] <= i_lw_count;
    if (pass_r == SQ_IDLE && phase_r[slot_r] == PH_LOGITS && count == '0) wsum_r[slot_r] <= '0;
    if (pass_r == SQ_WGT && pass_end) wsum_r[slot_r] <= wsum_acc_r;
  end

  // Store, not reset
  always_ff @(posedge i_clk) begin
    if (i_lw_valid) begin
      for (int g = 0; g < GATHER_POINTS; g++) begin
        if (i_lw_en[g]) begin
          off_r[i_lw_slot][i_lw_pos[g]] <= i_lw_off[g];
          for (int h = 0; h < MAX_H; h++) begin
            store_r[i_lw_slot][i_lw_pos[g]/2][(i_lw_pos[g]%2)*MAX_H+h] <= 32'(i_lw_logit[g][h]);
          end
        end
      end
    end
    if (write_en) store_r[slot_r][write_row] <= write_data;
  end

  // Weights for A.V
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int h = 0; h < MAX_H; h++) begin
        o_wr_weight[b][h] = store_r[i_wr_slot][i_wr_pos[b]/2][(i_wr_pos[b]%2)*MAX_H+h][15:0];
      end
    end
  end

  assign o_wr_wsum = wsum_r[i_wr_slot];
  assign o_phase   = phase_r;

`ifndef SYNTHESIS
  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_lw_valid |-> phase_r[i_lw_slot] == PH_FREE);
  a_exp_argument :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    pass_r == SQ_SUM && ctl_valid_r[2] |-> (bias_out[0][31] || bias_out[0][30:0] == '0
        || !ctl_ok_r[2][0]));
`endif

endmodule
