// FP32 add, four stages

module ty_fp_add
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  fp32_t i_a,
    input  fp32_t i_b,
    output logic  o_valid,
    output fp32_t o_s
);

  // Three guard bits below the mantissa, the last one sticky
  localparam int unsigned MAN_W = 24;
  localparam int unsigned EXT_W = 27;
  localparam int unsigned LZC_W = $clog2(EXT_W + 1);
  localparam int unsigned SHIFT_W = $clog2(EXT_W + 1);

  // Track the stage valids. Data flops load only behind a valid, so idle
  // lanes hold their value.
  logic [FP_ADD_LAT-1:0] stage_valid;

  ty_valid_delay #(
      .DEPTH(FP_ADD_LAT)
  ) u_valid (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .o_stage_valid(stage_valid)
  );

  assign o_valid = stage_valid[FP_ADD_LAT-1];

  // Stage 1: order by magnitude, exponent difference, coarse alignment
  logic                swap;
  fp32_t               larger;
  fp32_t               smaller;
  logic  [        7:0] exp_a;
  logic  [        7:0] exp_b;
  logic  [        7:0] diff_ab;
  logic  [        7:0] diff_ba;
  logic                a_exp_ge;
  logic  [SHIFT_W-1:0] shift_ab;
  logic  [SHIFT_W-1:0] shift_ba;
  logic  [  EXT_W-1:0] coarse_a;
  logic  [  EXT_W-1:0] coarse_b;
  logic  [SHIFT_W-1:0] tail_a;
  logic  [SHIFT_W-1:0] tail_b;
  logic                special;
  fp32_t               special_value;

  always_comb begin
    swap    = (i_b[30:0] > i_a[30:0]);
    larger  = swap ? i_b : i_a;
    smaller = swap ? i_a : i_b;
    exp_a   = (i_a[30:23] == '0) ? 8'd1 : i_a[30:23];
    exp_b   = (i_b[30:23] == '0) ? 8'd1 : i_b[30:23];
    // Subtract by the complement, so that synthesis builds both differences
    // beside the magnitude compare and does not share one subtractor behind it
    diff_ab  = exp_a + ~exp_b + 8'd1;
    diff_ba  = exp_b + ~exp_a + 8'd1;
    a_exp_ge = (exp_a >= exp_b);
    shift_ab = (diff_ab >= 8'(EXT_W)) ? SHIFT_W'(EXT_W) : SHIFT_W'(diff_ab);
    shift_ba = (diff_ba >= 8'(EXT_W)) ? SHIFT_W'(EXT_W) : SHIFT_W'(diff_ba);

    // Align each operand in steps of eight, as if it were the smaller one,
    // beside the compare. Stage 2 then shifts by at most seven.
    coarse_a = {(i_a[30:23] != '0), i_a[22:0], 3'b000} >> {shift_ba[SHIFT_W-1:3], 3'b000};
    coarse_b = {(i_b[30:23] != '0), i_b[22:0], 3'b000} >> {shift_ab[SHIFT_W-1:3], 3'b000};

    // Position of the lowest one of each extended mantissa, EXT_W when zero
    tail_a  = SHIFT_W'(EXT_W);
    tail_b  = SHIFT_W'(EXT_W);
    for (int i = MAN_W - 1; i >= 0; i--) begin
      if ((i == MAN_W - 1) ? (i_a[30:23] != '0) : i_a[i]) tail_a = SHIFT_W'(i + EXT_W - MAN_W);
      if ((i == MAN_W - 1) ? (i_b[30:23] != '0) : i_b[i]) tail_b = SHIFT_W'(i + EXT_W - MAN_W);
    end

    // Infinities and NaNs
    special       = (i_a[30:23] == '1) || (i_b[30:23] == '1);
    special_value = larger;
    if (larger[22:0] != '0) special_value = FP_QNAN;
    else if ((smaller[30:0] == larger[30:0]) && (smaller[31] != larger[31]))
      special_value = FP_QNAN;
  end

  logic                sign_1r;
  logic  [        7:0] exp_1r;
  logic  [  MAN_W-1:0] man_larger_1r;
  logic  [  EXT_W-1:0] coarse_1r;
  logic  [SHIFT_W-1:0] shift_1r;
  logic  [SHIFT_W-1:0] tail_1r;
  logic                subtract_1r;
  logic                both_neg_1r;
  logic                special_1r;
  fp32_t               special_value_1r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      sign_1r          <= larger[31];
      // Equal exponents give a shift of 0 either way, so the exponent
      // compare chooses these in place of the magnitude compare
      exp_1r           <= a_exp_ge ? exp_a : exp_b;
      man_larger_1r    <= {(larger[30:23] != '0), larger[22:0]};
      coarse_1r        <= swap ? coarse_a : coarse_b;
      shift_1r         <= a_exp_ge ? shift_ab : shift_ba;
      tail_1r          <= swap ? tail_a : tail_b;
      subtract_1r      <= larger[31] ^ smaller[31];
      both_neg_1r      <= larger[31] && smaller[31];
      special_1r       <= special;
      special_value_1r <= special_value;
    end
  end

  // Stage 2: align the smaller operand and add. The sticky bit compares the
  // shift with the lowest one found in stage 1, which keeps the shift
  // amount off a mask and lowers its fan-out.
  logic [EXT_W-1:0] aligned;
  logic [  EXT_W:0] sum;

  always_comb begin
    aligned = coarse_1r >> shift_1r[2:0];
    aligned[0] = aligned[0] | (shift_1r > tail_1r);
    sum = subtract_1r ? {1'b0, man_larger_1r, 3'b000} - {1'b0, aligned}
        : {1'b0, man_larger_1r, 3'b000} + {1'b0, aligned};
  end

  logic            sign_2r;
  logic  [    7:0] exp_2r;
  logic  [EXT_W:0] sum_2r;
  logic            both_neg_2r;
  logic            special_2r;
  fp32_t           special_value_2r;

  always_ff @(posedge i_clk) begin
    if (stage_valid[0]) begin
      sign_2r          <= sign_1r;
      exp_2r           <= exp_1r;
      sum_2r           <= sum;
      both_neg_2r      <= both_neg_1r;
      special_2r       <= special_1r;
      special_value_2r <= special_value_1r;
    end
  end

  // Stage 3: count leading zeros and normalize
  logic        [LZC_W-1:0] lead_zeros;
  logic        [      7:0] limit;
  logic        [      7:0] left;
  logic        [EXT_W-1:0] norm;
  logic signed [      9:0] expo;

  always_comb begin
    lead_zeros = LZC_W'(EXT_W);
    for (int i = 0; i < EXT_W; i++) begin
      if (sum_2r[i]) lead_zeros = LZC_W'(EXT_W - 1 - i);
    end
    expo  = $signed({2'b00, exp_2r});
    limit = exp_2r - 8'd1;
    left  = '0;
    if (sum_2r[EXT_W]) begin
      norm = {sum_2r[EXT_W:2], |sum_2r[1:0]};
      expo = expo + 10'sd1;
    end else begin
      // Stop at the subnormal range, whose exponent field is 0
      left = (8'(lead_zeros) < limit) ? 8'(lead_zeros) : limit;
      norm = sum_2r[EXT_W-1:0] << left;
      expo = expo - $signed({2'b00, left});
      if (!norm[EXT_W-1]) expo = 10'sd0;
    end
  end

  logic                    sign_3r;
  logic        [EXT_W-1:0] norm_3r;
  logic signed [      9:0] expo_3r;
  logic                    zero_3r;
  logic                    both_neg_3r;
  logic                    special_3r;
  fp32_t                   special_value_3r;

  always_ff @(posedge i_clk) begin
    if (stage_valid[1]) begin
      sign_3r          <= sign_2r;
      norm_3r          <= norm;
      expo_3r          <= expo;
      zero_3r          <= (sum_2r == '0);
      both_neg_3r      <= both_neg_2r;
      special_3r       <= special_2r;
      special_value_3r <= special_value_2r;
    end
  end

  // Stage 4: round to nearest even
  logic signed [ 9:0] expo_out;
  logic        [24:0] mant;
  logic               round_bit;
  logic               sticky;
  fp32_t              result;

  always_comb begin
    expo_out  = expo_3r;
    round_bit = norm_3r[2];
    sticky    = |norm_3r[1:0];
    mant      = {1'b0, norm_3r[EXT_W-1:3]} + 25'(round_bit && (sticky || norm_3r[3]));
    if (mant[24]) begin
      mant     = mant >> 1;
      expo_out = expo_out + 10'sd1;
    end else if (expo_out == 10'sd0 && mant[23]) begin
      expo_out = 10'sd1;
    end
    if (special_3r) result = special_value_3r;
    else if (zero_3r) result = {both_neg_3r, 31'b0};
    else if (expo_out >= 10'sd255) result = {sign_3r, 8'hff, 23'b0};
    else result = {sign_3r, expo_out[7:0], mant[22:0]};
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[2]) o_s <= result;
  end

endmodule
