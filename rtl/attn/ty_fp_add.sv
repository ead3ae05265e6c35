// FP32 add, two stages

module ty_fp_add
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
(
  input  logic  i_clk,
  input  fp32_t i_a,
  input  fp32_t i_b,
  output fp32_t o_s
);

  localparam int unsigned EXT_W = 27;

  // Order operands by magnitude and align the smaller one
  logic             swap;
  fp32_t            larger;
  fp32_t            smaller;
  logic [7:0]       exp_larger;
  logic [7:0]       exp_smaller;
  logic [7:0]       shift;
  logic [EXT_W-1:0] man_larger;
  logic [EXT_W-1:0] man_smaller;
  logic [EXT_W-1:0] aligned;
  logic             special;
  fp32_t            special_value;

  always_comb begin
    swap      = (i_b[30:0] > i_a[30:0]);
    larger       = swap ? i_b : i_a;
    smaller     = swap ? i_a : i_b;
    exp_larger   = (larger[30:23] == '0) ? 8'd1 : larger[30:23];
    exp_smaller = (smaller[30:23] == '0) ? 8'd1 : smaller[30:23];
    shift     = exp_larger - exp_smaller;
    man_larger   = {(larger[30:23] != '0), larger[22:0], 3'b000};
    man_smaller = {(smaller[30:23] != '0), smaller[22:0], 3'b000};
    if (shift >= 8'(EXT_W)) begin
      aligned = EXT_W'(man_smaller != '0);
    end else begin
      aligned = man_smaller >> shift;
      aligned[0] = aligned[0] | ((man_smaller & ~({EXT_W{1'b1}} << shift)) != '0);
    end

    // Infinities and NaNs
    special       = (i_a[30:23] == '1) || (i_b[30:23] == '1);
    special_value = larger;
    if (larger[22:0] != '0) special_value = FP_QNAN;
    else if ((smaller[30:0] == larger[30:0]) && (smaller[31] != larger[31])) special_value = FP_QNAN;
  end

  logic             sign_r;
  logic [7:0]       exp_r;
  logic [EXT_W-1:0] man_larger_r;
  logic [EXT_W-1:0] aligned_r;
  logic             subtract_r;
  logic             both_neg_r;
  logic             special_r;
  fp32_t            special_value_r;

  always_ff @(posedge i_clk) begin
    sign_r          <= larger[31];
    exp_r           <= exp_larger;
    man_larger_r       <= man_larger;
    aligned_r       <= aligned;
    subtract_r      <= larger[31] ^ smaller[31];
    both_neg_r      <= larger[31] && smaller[31];
    special_r       <= special;
    special_value_r <= special_value;
  end

  // Add, normalize, round to nearest even
  logic [EXT_W:0]     sum;
  logic [EXT_W:0]     norm;
  logic signed [9:0]  expo;
  int unsigned        lead_zeros;
  int unsigned        left;
  logic [24:0]        mant;
  logic               round_bit;
  logic               sticky;
  fp32_t              result;

  always_comb begin
    sum  = subtract_r ? {1'b0, man_larger_r} - {1'b0, aligned_r} : {1'b0, man_larger_r} + {1'b0, aligned_r};
    expo = $signed({2'b00, exp_r});
    norm = sum;
    if (sum[EXT_W]) begin
      norm = {1'b0, sum[EXT_W:2], |sum[1:0]};
      expo = expo + 10'sd1;
    end else begin
      lead_zeros = EXT_W;
      for (int i = 0; i < EXT_W; i++) begin
        if (sum[i]) lead_zeros = EXT_W - 1 - i;
      end

      // Stop at the subnormal range, whose exponent field is 0
      left = (lead_zeros < 32'(exp_r) - 1) ? lead_zeros : 32'(exp_r) - 1;
      norm = sum << left;
      expo = expo - 10'(left);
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
    if (special_r) result = special_value_r;
    else if (sum == '0) result = {both_neg_r, 31'b0};
    else if (expo >= 10'sd255) result = {sign_r, 8'hff, 23'b0};
    else result = {sign_r, expo[7:0], mant[22:0]};
  end

  always_ff @(posedge i_clk) begin
    o_s <= result;
  end

endmodule
