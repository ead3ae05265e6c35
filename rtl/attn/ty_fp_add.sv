// FP32 add, three stages

module ty_fp_add
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
(
    input  logic  i_clk,
    input  fp32_t i_a,
    input  fp32_t i_b,
    output fp32_t o_s
);

  // Three guard bits below the mantissa, the last one sticky
  localparam int unsigned EXT_W = 27;
  localparam int unsigned LZC_W = $clog2(EXT_W + 1);

  // Stage 1: order by magnitude, align the smaller operand
  logic              swap;
  fp32_t             larger;
  fp32_t             smaller;
  logic  [      7:0] exp_larger;
  logic  [      7:0] exp_smaller;
  logic  [      7:0] shift;
  logic  [EXT_W-1:0] man_larger;
  logic  [EXT_W-1:0] man_smaller;
  logic  [EXT_W-1:0] aligned;
  logic              special;
  fp32_t             special_value;

  always_comb begin
    swap        = (i_b[30:0] > i_a[30:0]);
    larger      = swap ? i_b : i_a;
    smaller     = swap ? i_a : i_b;
    exp_larger  = (larger[30:23] == '0) ? 8'd1 : larger[30:23];
    exp_smaller = (smaller[30:23] == '0) ? 8'd1 : smaller[30:23];
    shift       = exp_larger - exp_smaller;
    man_larger  = {(larger[30:23] != '0), larger[22:0], 3'b000};
    man_smaller = {(smaller[30:23] != '0), smaller[22:0], 3'b000};
    if (shift >= 8'(EXT_W)) begin
      aligned = EXT_W'(man_smaller != '0);
    end else begin
      aligned    = man_smaller >> shift;
      aligned[0] = aligned[0] | ((man_smaller & ~({EXT_W{1'b1}} << shift)) != '0);
    end

    // Infinities and NaNs
    special       = (i_a[30:23] == '1) || (i_b[30:23] == '1);
    special_value = larger;
    if (larger[22:0] != '0) special_value = FP_QNAN;
    else if ((smaller[30:0] == larger[30:0]) && (smaller[31] != larger[31]))
      special_value = FP_QNAN;
  end

  logic              sign_1r;
  logic  [      7:0] exp_1r;
  logic  [EXT_W-1:0] man_larger_1r;
  logic  [EXT_W-1:0] aligned_1r;
  logic              subtract_1r;
  logic              both_neg_1r;
  logic              special_1r;
  fp32_t             special_value_1r;

  always_ff @(posedge i_clk) begin
    sign_1r          <= larger[31];
    exp_1r           <= exp_larger;
    man_larger_1r    <= man_larger;
    aligned_1r       <= aligned;
    subtract_1r      <= larger[31] ^ smaller[31];
    both_neg_1r      <= larger[31] && smaller[31];
    special_1r       <= special;
    special_value_1r <= special_value;
  end

  // Stage 2: add and count leading zeros
  logic [  EXT_W:0] sum;
  logic [LZC_W-1:0] lead_zeros;

  always_comb begin
    sum = subtract_1r ? {1'b0, man_larger_1r} - {1'b0, aligned_1r}
        : {1'b0, man_larger_1r} + {1'b0, aligned_1r};
    lead_zeros = LZC_W'(EXT_W);
    for (int i = 0; i < EXT_W; i++) begin
      if (sum[i]) lead_zeros = LZC_W'(EXT_W - 1 - i);
    end
  end

  logic              sign_2r;
  logic  [      7:0] exp_2r;
  logic  [  EXT_W:0] sum_2r;
  logic  [LZC_W-1:0] lead_zeros_2r;
  logic              both_neg_2r;
  logic              special_2r;
  fp32_t             special_value_2r;

  always_ff @(posedge i_clk) begin
    sign_2r          <= sign_1r;
    exp_2r           <= exp_1r;
    sum_2r           <= sum;
    lead_zeros_2r    <= lead_zeros;
    both_neg_2r      <= both_neg_1r;
    special_2r       <= special_1r;
    special_value_2r <= special_value_1r;
  end

  // Stage 3: normalize and round to nearest even
  logic        [EXT_W:0] norm;
  logic signed [    9:0] expo;
  logic        [    7:0] left;
  logic        [   24:0] mant;
  logic                  round_bit;
  logic                  sticky;
  fp32_t                 result;

  always_comb begin
    expo = $signed({2'b00, exp_2r});
    norm = sum_2r;
    left = '0;
    if (sum_2r[EXT_W]) begin
      norm = {1'b0, sum_2r[EXT_W:2], |sum_2r[1:0]};
      expo = expo + 10'sd1;
    end else begin
      // Stop at the subnormal range, whose exponent field is 0
      left = (8'(lead_zeros_2r) < exp_2r - 8'd1) ? 8'(lead_zeros_2r) : exp_2r - 8'd1;
      norm = sum_2r << left;
      expo = expo - $signed({2'b00, left});
      if (!norm[EXT_W-1]) expo = 10'sd0;
    end
    round_bit = norm[2];
    sticky    = |norm[1:0];
    mant      = {1'b0, norm[EXT_W-1:3]} + 25'(round_bit && (sticky || norm[3]));
    if (mant[24]) begin
      mant = mant >> 1;
      expo = expo + 10'sd1;
    end else if (expo == 10'sd0 && mant[23]) begin
      expo = 10'sd1;
    end
    if (special_2r) result = special_value_2r;
    else if (sum_2r == '0) result = {both_neg_2r, 31'b0};
    else if (expo >= 10'sd255) result = {sign_2r, 8'hff, 23'b0};
    else result = {sign_2r, expo[7:0], mant[22:0]};
  end

  always_ff @(posedge i_clk) begin
    o_s <= result;
  end

endmodule
