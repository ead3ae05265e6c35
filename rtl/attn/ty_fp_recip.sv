// FP32 reciprocal

module ty_fp_recip
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
  import ty_fp_tables_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  fp32_t i_x,
    output logic  o_valid,
    output fp32_t o_r
);

  // Zero and subnormal inputs give infinity, and results below the normal
  // range flush to zero.
  typedef enum logic [1:0] {
    RC_NORMAL = 2'd0,
    RC_INF    = 2'd1,
    RC_ZERO   = 2'd2,
    RC_NAN    = 2'd3
  } recip_case_e;

  recip_case_e kind;

  // Products are built from parts of at most 13 by 9 bits
  localparam int unsigned MY_COL_W = 12;
  localparam int unsigned MY_ROW_W = 9;
  localparam int unsigned MY_COLS = 2;
  localparam int unsigned MY_ROWS = 2;
  localparam int unsigned MY_PART_W = MY_COL_W + MY_ROW_W;
  localparam int unsigned QY_COL_W = 13;
  localparam int unsigned QY_ROW_W = 9;
  localparam int unsigned QY_COLS = 2;
  localparam int unsigned QY_ROWS = 2;
  localparam int unsigned QY_PART_W = QY_COL_W + QY_ROW_W + 1;

  always_comb begin
    if (i_x[30:23] == '0) kind = RC_INF;
    else if (i_x[30:23] == '1) kind = (i_x[22:0] == '0) ? RC_ZERO : RC_NAN;
    else kind = RC_NORMAL;
  end

  // Track the stage valids. Data flops load only behind a valid, so idle
  // lanes hold their value.
  logic [FP_RECIP_LAT-1:0] stage_valid;

  ty_valid_delay #(
      .DEPTH(FP_RECIP_LAT)
  ) u_valid (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .o_stage_valid(stage_valid)
  );

  assign o_valid = stage_valid[FP_RECIP_LAT-1];

  // Stage 1: seed from the top eight mantissa bits
  logic        [23:0] man_r;
  logic        [16:0] seed_r;
  logic        [ 7:0] exp_r;
  logic               sign_r;
  recip_case_e        kind_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      man_r  <= {1'b1, i_x[22:0]};
      seed_r <= RECIP_SEED[i_x[22:15]];
      exp_r  <= i_x[30:23];
      sign_r <= i_x[31];
      kind_r <= kind;
    end
  end

  // Stage 2: m y0, partial products of 12 by 9 bits
  logic [MY_ROWS*MY_ROW_W-1:0] seed_wide;

  assign seed_wide = (MY_ROWS * MY_ROW_W)'(seed_r);

  logic        [MY_ROWS-1:0][MY_COLS-1:0][MY_PART_W-1:0] my_part_r;
  logic        [       16:0]                             seed_2r;
  logic        [        7:0]                             exp_2r;
  logic                                                  sign_2r;
  recip_case_e                                           kind_2r;

  always_ff @(posedge i_clk) begin
    if (stage_valid[0]) begin
      for (int j = 0; j < MY_ROWS; j++) begin
        for (int i = 0; i < MY_COLS; i++) begin
          my_part_r[j][i] <= MY_PART_W'(man_r[MY_COL_W*i+:MY_COL_W] * seed_wide[MY_ROW_W*j+:MY_ROW_W]);
        end
      end
      seed_2r <= seed_r;
      exp_2r  <= exp_r;
      sign_2r <= sign_r;
      kind_2r <= kind_r;
    end
  end

  // Stage 3: error term d = 1 - m y0, in Q0.32
  // verilator lint_off UNUSEDSIGNAL
  // The low bits of d are below the precision kept
  logic signed [42:0] err_full;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [25:0] err_r;
  logic        [16:0] seed_3r;
  logic        [ 7:0] exp_3r;
  logic               sign_3r;
  recip_case_e        kind_3r;

  always_comb begin
    err_full = $signed(43'(1) <<< 39);
    for (int j = 0; j < MY_ROWS; j++) begin
      for (int i = 0; i < MY_COLS; i++) begin
        err_full = err_full - $signed(43'(my_part_r[j][i]) << (MY_COL_W * i + MY_ROW_W * j));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[1]) begin
      err_r   <= err_full[32:7];
      seed_3r <= seed_2r;
      exp_3r  <= exp_2r;
      sign_3r <= sign_2r;
      kind_3r <= kind_2r;
    end
  end

  // Stage 4: d^2 from the top of d, partial products
  logic signed [17:0] err_top;
  logic signed [26:0] square_high_r;
  logic signed [27:0] square_low_r;
  logic signed [25:0] err_4r;
  logic        [16:0] seed_4r;
  logic        [ 7:0] exp_4r;
  logic               sign_4r;
  recip_case_e        kind_4r;

  assign err_top = err_r[24:7];

  always_ff @(posedge i_clk) begin
    if (stage_valid[2]) begin
      square_high_r <= 27'(err_top) * 27'($signed(err_top[17:9]));
      square_low_r  <= 28'(err_top) * 28'($signed({1'b0, err_top[8:0]}));
      err_4r        <= err_r;
      seed_4r       <= seed_3r;
      exp_4r        <= exp_3r;
      sign_4r       <= sign_3r;
      kind_4r       <= kind_3r;
    end
  end

  // Stage 5: e = d + d^2, since 1/m = y0 / (1 - d)
  // verilator lint_off UNUSEDSIGNAL
  // Only d^2 in Q0.32 is kept
  logic signed [36:0] square_full;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [25:0] sum_r;
  logic        [16:0] seed_5r;
  logic        [ 7:0] exp_5r;
  logic               sign_5r;
  recip_case_e        kind_5r;

  assign square_full = (37'(square_high_r) <<< 9) + 37'(square_low_r);

  always_ff @(posedge i_clk) begin
    if (stage_valid[3]) begin
      sum_r   <= err_4r + 26'(square_full >>> 18);
      seed_5r <= seed_4r;
      exp_5r  <= exp_4r;
      sign_5r <= sign_4r;
      kind_5r <= kind_4r;
    end
  end

  // Stage 6: y0 e, partial products of 13 by 9 bits, the upper half of e
  // signed
  logic [QY_ROWS*QY_ROW_W-1:0] seed_wide_5r;

  assign seed_wide_5r = (QY_ROWS * QY_ROW_W)'(seed_5r);

  logic        [QY_ROWS-1:0][QY_COLS-1:0][QY_PART_W-1:0] prod_part_r;
  logic        [       16:0]                             seed_6r;
  logic        [        7:0]                             exp_6r;
  logic                                                  sign_6r;
  recip_case_e                                           kind_6r;

  always_ff @(posedge i_clk) begin
    if (stage_valid[4]) begin
      for (int j = 0; j < QY_ROWS; j++) begin
        prod_part_r[j][0] <= QY_PART_W'($signed(
            {1'b0, sum_r[QY_COL_W-1:0]}
        )) * QY_PART_W'($signed(
            {1'b0, seed_wide_5r[QY_ROW_W*j+:QY_ROW_W]}
        ));
        prod_part_r[j][1] <= QY_PART_W'($signed(
            sum_r[2*QY_COL_W-1:QY_COL_W]
        )) * QY_PART_W'($signed(
            {1'b0, seed_wide_5r[QY_ROW_W*j+:QY_ROW_W]}
        ));
      end
      seed_6r <= seed_5r;
      exp_6r  <= exp_5r;
      sign_6r <= sign_5r;
      kind_6r <= kind_5r;
    end
  end

  // Stage 7: 1/m = y0 + y0 e, in Q1.32
  // verilator lint_off UNUSEDSIGNAL
  // Only the quotient in Q1.32 is kept
  logic signed [49:0] quot_full;
  // verilator lint_on UNUSEDSIGNAL
  logic        [32:0] frac_r;
  logic        [ 7:0] exp_7r;
  logic               sign_7r;
  recip_case_e        kind_7r;

  always_comb begin
    quot_full = $signed({1'b0, seed_6r, 32'b0});
    for (int j = 0; j < QY_ROWS; j++) begin
      for (int i = 0; i < QY_COLS; i++) begin
        quot_full = quot_full + (50'($signed(prod_part_r[j][i])) <<< (QY_COL_W * i + QY_ROW_W * j));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[5]) begin
      frac_r  <= quot_full[48:16];
      exp_7r  <= exp_6r;
      sign_7r <= sign_6r;
      kind_7r <= kind_6r;
    end
  end

  // Stage 8: normalize
  fp_norm_t    norm_r;
  logic        sign_8r;
  recip_case_e kind_8r;

  always_ff @(posedge i_clk) begin
    if (stage_valid[6]) begin
      norm_r  <= fp_norm_q32(frac_r, 10'sd127 - $signed({2'b00, exp_7r}));
      sign_8r <= sign_7r;
      kind_8r <= kind_7r;
    end
  end

  // Stage 9: round
  fp32_t result;

  always_comb begin
    case (kind_8r)
      RC_INF:  result = {sign_8r, FP_INF[30:0]};
      RC_ZERO: result = {sign_8r, 31'b0};
      RC_NAN:  result = FP_QNAN;
      default: begin
        result     = fp_round_norm(norm_r);
        result[31] = sign_8r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[7]) o_r <= result;
  end

endmodule
