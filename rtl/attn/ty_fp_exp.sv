// FP32 exp of a non-positive argument

module ty_fp_exp
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
  import ty_fp_tables_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The argument is never positive, so its sign is ignored
    input  fp32_t i_a,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  o_valid,
    output fp32_t o_p
);

  // log2(e) in Q1.34, in two parts of 18 and 17 bits
  localparam int unsigned Y_ROW_W = 18;
  localparam int unsigned Y_COL_W = 13;
  localparam int unsigned Y_ROWS = 2;
  localparam int unsigned Y_COLS = 3;
  localparam int unsigned Y_PART_W = Y_COL_W + Y_ROW_W;
  localparam logic [Y_ROW_W-1:0] LOG2E_PART[Y_ROWS] = '{18'h1d94b, 18'h17154};
  localparam int unsigned FIX_W = 39;
  localparam int unsigned Y_FULL_W = 74;
  localparam int unsigned Y_CUT = 28;
  localparam int unsigned Y_SUM_W = Y_FULL_W - Y_CUT;
  // y is summed in two halves split at bit 23
  localparam int unsigned Y_SPLIT = 23;
  localparam int unsigned Y_HIGH_W = Y_SUM_W - Y_SPLIT;
  localparam int unsigned Y_LOW_W = Y_SPLIT + 3;

  // Coarse times u, in parts of 13 by 9 bits
  localparam int unsigned CU_COL_W = 13;
  localparam int unsigned CU_ROW_W = 9;
  localparam int unsigned CU_COLS = 2;
  localparam int unsigned CU_ROWS = 3;
  localparam int unsigned CU_PART_W = CU_COL_W + CU_ROW_W;
  localparam int unsigned CU_SHIFT = 25;
  localparam int unsigned FRAC_FULL_W = 33 + CU_SHIFT;
  localparam int unsigned CU_CUT = 22;
  localparam int unsigned FRAC_SUM_W = FRAC_FULL_W - CU_CUT;
  // The fraction is summed in two halves split at bit 18, the lower one signed
  localparam int unsigned FRAC_SPLIT = 18;
  localparam int unsigned FRAC_HIGH_W = FRAC_SUM_W - FRAC_SPLIT;
  localparam int unsigned FRAC_LOW_W = FRAC_SPLIT + 4;

  // Fixed point magnitude, Q7.32
  logic [FIX_W-1:0] fixed;
  logic             flush;
  logic [      7:0] expo;

  always_comb begin
    expo  = i_a[30:23];
    fixed = '0;
    flush = 1'b0;
    if (expo >= 8'd134) begin
      flush = 1'b1;
    end else if (expo >= 8'd118) begin
      fixed = FIX_W'({1'b1, i_a[22:0]}) << (expo - 8'd118);
    end else if (expo > 8'd94) begin
      fixed = FIX_W'({1'b1, i_a[22:0]} >> (8'd118 - expo));
    end
  end

  // Track the stage valids. Data flops load only behind a valid, so idle
  // lanes hold their value.
  logic [FP_EXP_LAT-1:0] stage_valid;

  ty_valid_delay #(
      .DEPTH(FP_EXP_LAT)
  ) u_valid (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .o_stage_valid(stage_valid)
  );

  assign o_valid = stage_valid[FP_EXP_LAT-1];

  // Stage 1: operand
  logic [FIX_W-1:0] fixed_r;
  logic             flush_r;
  logic             nan_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      fixed_r <= fixed;
      flush_r <= flush && !(i_a[30:23] == '1 && i_a[22:0] != '0);
      nan_r   <= (i_a[30:23] == '1) && (i_a[22:0] != '0);
    end
  end

  // Stage 2: y = |a| log2(e), partial products of 13 by 18 bits
  logic [Y_ROWS-1:0][Y_COLS-1:0][Y_PART_W-1:0] y_part_r;
  logic                                        flush_2r;
  logic                                        nan_2r;

  always_ff @(posedge i_clk) begin
    if (stage_valid[0]) begin
      for (int j = 0; j < Y_ROWS; j++) begin
        for (int i = 0; i < Y_COLS; i++) begin
          y_part_r[j][i] <= Y_PART_W'(fixed_r[Y_COL_W*i+:Y_COL_W] * LOG2E_PART[j]);
        end
      end
      flush_2r <= flush_r;
      nan_2r   <= nan_r;
    end
  end

  // Stage 3: y in Q8.32, summed as two halves. Each partial product is cut
  // below 2^-38 to shorten the sum, which moves y by under 2^-35.
  logic [ Y_SUM_W-1:0] y_term   [Y_ROWS*Y_COLS];
  logic [Y_HIGH_W-1:0] y_high;
  logic [ Y_LOW_W-1:0] y_low;
  logic [Y_HIGH_W-1:0] y_high_r;
  logic [ Y_LOW_W-1:0] y_low_r;
  logic                flush_3r;
  logic                nan_3r;

  always_comb begin
    for (int j = 0; j < Y_ROWS; j++) begin
      for (int i = 0; i < Y_COLS; i++) begin
        // verilator lint_off UNUSEDSIGNAL
        // Bits below the cut are dropped
        logic [Y_FULL_W-1:0] term;
        // verilator lint_on UNUSEDSIGNAL
        term = Y_FULL_W'(y_part_r[j][i]) << (Y_COL_W * i + Y_ROW_W * j);
        y_term[j*Y_COLS+i] = term[Y_FULL_W-1:Y_CUT];
      end
    end
    y_high = '0;
    y_low  = '0;
    for (int k = 0; k < Y_ROWS * Y_COLS; k++) begin
      y_high = y_high + y_term[k][Y_SUM_W-1:Y_SPLIT];
      y_low  = y_low + Y_LOW_W'(y_term[k][Y_SPLIT-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[1]) begin
      y_high_r <= y_high;
      y_low_r  <= y_low;
      flush_3r <= flush_2r;
      nan_3r   <= nan_2r;
    end
  end

  // Stage 4: join the halves, with the carries of the lower one
  // verilator lint_off UNUSEDSIGNAL
  // Bits below Q8.32 are dropped
  logic [Y_SUM_W-1:0] y_sum;
  // verilator lint_on UNUSEDSIGNAL
  logic [       39:0] y_r;
  logic               flush_4r;
  logic               nan_4r;

  assign y_sum = {y_high_r + Y_HIGH_W'(y_low_r >> Y_SPLIT), y_low_r[Y_SPLIT-1:0]};

  always_ff @(posedge i_clk) begin
    if (stage_valid[2]) begin
      y_r      <= y_sum[Y_SUM_W-1:Y_SUM_W-40];
      flush_4r <= flush_3r;
      nan_4r   <= nan_3r;
    end
  end

  // Stage 5: tables, 2^-y = 2^-whole coarse (1 - u) with u = delta + r slope
  logic [32:0] coarse_r;
  logic [24:0] delta_r;
  logic [23:0] slope_r;
  logic [17:0] rest_r;
  logic [ 7:0] whole_r;
  logic        flush_5r;
  logic        nan_5r;

  always_ff @(posedge i_clk) begin
    if (stage_valid[3]) begin
      coarse_r <= EXP_COARSE[y_r[31:25]];
      delta_r  <= EXP_DELTA[y_r[24:18]];
      slope_r  <= EXP_SLOPE[y_r[24:18]];
      rest_r   <= y_r[17:0];
      whole_r  <= y_r[39:32];
      flush_5r <= flush_4r;
      nan_5r   <= nan_4r;
    end
  end

  // Stage 6: linear term of the remainder, partial products
  logic [32:0] linear_high_r;
  logic [32:0] linear_low_r;
  logic [32:0] coarse_6r;
  logic [24:0] delta_6r;
  logic [ 7:0] whole_6r;
  logic        flush_6r;
  logic        nan_6r;

  always_ff @(posedge i_clk) begin
    if (stage_valid[4]) begin
      linear_high_r <= rest_r[17:9] * slope_r;
      linear_low_r  <= rest_r[8:0] * slope_r;
      coarse_6r     <= coarse_r;
      delta_6r      <= delta_r;
      whole_6r      <= whole_r;
      flush_6r      <= flush_5r;
      nan_6r        <= nan_5r;
    end
  end

  // Stage 7: u in Q0.32
  // verilator lint_off UNUSEDSIGNAL
  // Only the linear term in Q0.32 is kept
  logic [41:0] linear_sum;
  // verilator lint_on UNUSEDSIGNAL
  logic [24:0] u_r;
  logic [32:0] coarse_7r;
  logic [ 7:0] whole_7r;
  logic        flush_7r;
  logic        nan_7r;

  assign linear_sum = {linear_high_r, 9'b0} + 42'(linear_low_r);

  always_ff @(posedge i_clk) begin
    if (stage_valid[5]) begin
      u_r       <= delta_6r + 25'(linear_sum[41:24]);
      coarse_7r <= coarse_6r;
      whole_7r  <= whole_6r;
      flush_7r  <= flush_6r;
      nan_7r    <= nan_6r;
    end
  end

  // Stage 8: coarse u, partial products of 13 by 9 bits on the top 26
  // bits of coarse
  logic [CU_ROWS*CU_ROW_W-1:0]                             u_wide;
  logic [         CU_ROWS-1:0][CU_COLS-1:0][CU_PART_W-1:0] cu_part_r;
  logic [                32:0]                             coarse_8r;
  logic [                 7:0]                             whole_8r;
  logic                                                    flush_8r;
  logic                                                    nan_8r;

  assign u_wide = (CU_ROWS * CU_ROW_W)'(u_r);

  always_ff @(posedge i_clk) begin
    if (stage_valid[6]) begin
      for (int j = 0; j < CU_ROWS; j++) begin
        for (int i = 0; i < CU_COLS; i++) begin
          cu_part_r[j][i] <= CU_PART_W'(coarse_7r[7+CU_COL_W*i+:CU_COL_W] * u_wide[CU_ROW_W*j+:CU_ROW_W]);
        end
      end
      coarse_8r <= coarse_7r;
      whole_8r  <= whole_7r;
      flush_8r  <= flush_7r;
      nan_8r    <= nan_7r;
    end
  end

  // Stage 9: fraction = coarse - coarse u, in Q1.32, summed as two halves.
  // Each partial product is cut below 2^-35 to shorten the sum, which moves
  // the fraction by under 2^-32. The lower half keeps its borrows in a
  // signed sum, so that neither half needs a carry from the other.
  logic        [ FRAC_SUM_W-1:0] minuend;
  logic        [ FRAC_SUM_W-1:0] cut_term     [CU_ROWS*CU_COLS];
  logic        [FRAC_HIGH_W-1:0] frac_high;
  logic signed [ FRAC_LOW_W-1:0] frac_low;
  logic        [FRAC_HIGH_W-1:0] frac_high_9r;
  logic signed [ FRAC_LOW_W-1:0] frac_low_9r;
  logic        [            7:0] whole_9r;
  logic                          flush_9r;
  logic                          nan_9r;

  always_comb begin
    minuend = FRAC_SUM_W'(coarse_8r) << (CU_SHIFT - CU_CUT);
    for (int j = 0; j < CU_ROWS; j++) begin
      for (int i = 0; i < CU_COLS; i++) begin
        // verilator lint_off UNUSEDSIGNAL
        // Bits below the cut are dropped
        logic [FRAC_FULL_W-1:0] term;
        // verilator lint_on UNUSEDSIGNAL
        term = FRAC_FULL_W'(cu_part_r[j][i]) << (CU_COL_W * i + CU_ROW_W * j);
        cut_term[j*CU_COLS+i] = term[FRAC_FULL_W-1:CU_CUT];
      end
    end
    frac_high = minuend[FRAC_SUM_W-1:FRAC_SPLIT];
    frac_low  = FRAC_LOW_W'(minuend[FRAC_SPLIT-1:0]);
    for (int k = 0; k < CU_ROWS * CU_COLS; k++) begin
      frac_high = frac_high - cut_term[k][FRAC_SUM_W-1:FRAC_SPLIT];
      frac_low  = frac_low - FRAC_LOW_W'(cut_term[k][FRAC_SPLIT-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[7]) begin
      frac_high_9r <= frac_high;
      frac_low_9r  <= frac_low;
      whole_9r     <= whole_8r;
      flush_9r     <= flush_8r;
      nan_9r       <= nan_8r;
    end
  end

  // Stage 10: join the halves, with the borrows of the lower one
  // verilator lint_off UNUSEDSIGNAL
  // Bits below Q1.32 are dropped
  logic [FRAC_SUM_W-1:0] frac_full;
  // verilator lint_on UNUSEDSIGNAL
  logic [          32:0] frac_r;
  logic [           7:0] whole_10r;
  logic                  flush_10r;
  logic                  nan_10r;

  assign frac_full = {
    frac_high_9r + FRAC_HIGH_W'(frac_low_9r >>> FRAC_SPLIT), frac_low_9r[FRAC_SPLIT-1:0]
  };

  always_ff @(posedge i_clk) begin
    if (stage_valid[8]) begin
      frac_r <= frac_full[FRAC_SUM_W-1:CU_SHIFT-CU_CUT];
      whole_10r <= whole_9r;
      flush_10r <= flush_9r;
      nan_10r <= nan_9r;
    end
  end

  // Stage 11: normalize, scale by 2^-whole
  fp_norm_t norm_r;
  logic     flush_11r;
  logic     nan_11r;

  always_ff @(posedge i_clk) begin
    if (stage_valid[9]) begin
      norm_r    <= fp_norm_q32(frac_r, -$signed({2'b00, whole_10r}));
      flush_11r <= flush_10r;
      nan_11r   <= nan_10r;
    end
  end

  // Stage 12: round
  fp32_t result;

  always_comb begin
    if (nan_11r) result = FP_QNAN;
    else if (flush_11r) result = FP_ZERO;
    else result = fp_round_norm(norm_r);
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[10]) o_p <= result;
  end

endmodule
