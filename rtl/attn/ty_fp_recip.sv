// FP32 reciprocal

module ty_fp_recip
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
  import ty_fp_tables_pkg::*;
(
    input  logic  i_clk,
    input  fp32_t i_x,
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

  always_comb begin
    if (i_x[30:23] == '0) kind = RC_INF;
    else if (i_x[30:23] == '1) kind = (i_x[22:0] == '0) ? RC_ZERO : RC_NAN;
    else kind = RC_NORMAL;
  end

  // Stage 1: seed from the top eight mantissa bits
  logic        [23:0] man_r;
  logic        [16:0] seed_r;
  logic        [ 7:0] exp_r;
  logic               sign_r;
  recip_case_e        kind_r;

  always_ff @(posedge i_clk) begin
    man_r  <= {1'b1, i_x[22:0]};
    seed_r <= RECIP_SEED[i_x[22:15]];
    exp_r  <= i_x[30:23];
    sign_r <= i_x[31];
    kind_r <= kind;
  end

  // Stage 2: m y0
  logic        [40:0] my_r;
  logic        [16:0] seed_2r;
  logic        [ 7:0] exp_2r;
  logic               sign_2r;
  recip_case_e        kind_2r;

  always_ff @(posedge i_clk) begin
    my_r    <= 41'(man_r) * 41'(seed_r);
    seed_2r <= seed_r;
    exp_2r  <= exp_r;
    sign_2r <= sign_r;
    kind_2r <= kind_r;
  end

  // Stage 3: error term d = 1 - m y0, units 2^-39
  logic signed [41:0] err_r;
  logic        [16:0] seed_e;
  logic        [ 7:0] exp_e;
  logic               sign_e;
  recip_case_e        kind_e;

  always_ff @(posedge i_clk) begin
    err_r  <= $signed(42'(1) <<< 39) - $signed({1'b0, my_r});
    seed_e <= seed_2r;
    exp_e  <= exp_2r;
    sign_e <= sign_2r;
    kind_e <= kind_2r;
  end

  // Stage 4: square of the error term, partial products
  logic signed [31:0] err_short;
  logic signed [47:0] square_high_r;
  logic signed [47:0] square_low_r;
  logic signed [41:0] err_3r;
  logic        [16:0] seed_3r;
  logic        [ 7:0] exp_3r;
  logic               sign_3r;
  recip_case_e        kind_3r;

  assign err_short = err_r[31:0];

  always_ff @(posedge i_clk) begin
    square_high_r <= 48'(err_short) * 48'($signed(err_short[31:16]));
    square_low_r  <= 48'(err_short) * 48'($signed({1'b0, err_short[15:0]}));
    err_3r        <= err_r;
    seed_3r       <= seed_e;
    exp_3r        <= exp_e;
    sign_3r       <= sign_e;
    kind_3r       <= kind_e;
  end

  // Stage 5: sum the square
  logic signed [63:0] square_full;
  logic signed [24:0] square_r;
  logic signed [41:0] err_4r;
  logic        [16:0] seed_s;
  logic        [ 7:0] exp_s;
  logic               sign_s;
  recip_case_e        kind_s;

  assign square_full = (64'(square_high_r) <<< 16) + 64'(square_low_r);

  always_ff @(posedge i_clk) begin
    square_r <= 25'(square_full >>> 39);
    err_4r   <= err_3r;
    seed_s   <= seed_3r;
    exp_s    <= exp_3r;
    sign_s   <= sign_3r;
    kind_s   <= kind_3r;
  end

  // Stage 6: q = 1 + d + d^2, since 1/m = y0 / (1 - d)
  logic        [41:0] q_r;
  logic        [16:0] seed_4r;
  logic        [ 7:0] exp_4r;
  logic               sign_4r;
  recip_case_e        kind_4r;

  always_ff @(posedge i_clk) begin
    q_r     <= 42'((42'(1) << 39) + err_4r + 42'(square_r));
    seed_4r <= seed_s;
    exp_4r  <= exp_s;
    sign_4r <= sign_s;
    kind_4r <= kind_s;
  end

  // Stage 7: y0 q, partial products
  logic        [50:0] prod_high_r;
  logic        [49:0] prod_low_r;
  logic        [ 7:0] exp_5r;
  logic               sign_5r;
  recip_case_e        kind_5r;

  always_ff @(posedge i_clk) begin
    prod_high_r <= q_r * seed_4r[16:8];
    prod_low_r  <= q_r * seed_4r[7:0];
    exp_5r      <= exp_4r;
    sign_5r     <= sign_4r;
    kind_5r     <= kind_4r;
  end

  // Stage 8: 1/m in Q1.32
  // verilator lint_off UNUSEDSIGNAL
  // Only the quotient in Q1.32 is kept
  logic        [58:0] prod_full;
  // verilator lint_on UNUSEDSIGNAL
  logic        [32:0] frac_r;
  logic        [ 7:0] exp_6r;
  logic               sign_6r;
  recip_case_e        kind_6r;

  assign prod_full = {prod_high_r, 8'b0} + 59'(prod_low_r);

  always_ff @(posedge i_clk) begin
    frac_r  <= prod_full[55:23];
    exp_6r  <= exp_5r;
    sign_6r <= sign_5r;
    kind_6r <= kind_5r;
  end

  // Stage 9: round
  fp32_t result;

  always_comb begin
    case (kind_6r)
      RC_INF:  result = {sign_6r, FP_INF[30:0]};
      RC_ZERO: result = {sign_6r, 31'b0};
      RC_NAN:  result = FP_QNAN;
      default: begin
        result     = fp_round_q32(frac_r, 10'sd127 - $signed({2'b00, exp_6r}));
        result[31] = sign_6r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    o_r <= result;
  end

endmodule
