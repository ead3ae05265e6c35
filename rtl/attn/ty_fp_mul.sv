// FP32 multiply, three stages

module ty_fp_mul
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
(
    input  logic  i_clk,
    input  fp32_t i_a,
    input  fp32_t i_b,
    output fp32_t o_p
);

  // Subnormal inputs count as zero and results below the normal range
  // flush to zero. The attention operands never reach either range.
  logic        sign_r;
  logic [ 9:0] expo_r;
  logic        zero_r;
  logic        inf_r;
  logic        nan_r;
  logic [35:0] part_high_r;
  logic [35:0] part_low_r;

  logic [23:0] man_a;
  logic [23:0] man_b;
  logic        zero_a;
  logic        zero_b;
  logic        inf_a;
  logic        inf_b;
  logic        nan_a;
  logic        nan_b;

  // Unpack
  assign zero_a = (i_a[30:23] == '0);
  assign zero_b = (i_b[30:23] == '0);
  assign inf_a  = (i_a[30:23] == '1) && (i_a[22:0] == '0);
  assign inf_b  = (i_b[30:23] == '1) && (i_b[22:0] == '0);
  assign nan_a  = (i_a[30:23] == '1) && (i_a[22:0] != '0);
  assign nan_b  = (i_b[30:23] == '1) && (i_b[22:0] != '0);
  assign man_a  = {1'b1, i_a[22:0]};
  assign man_b  = {1'b1, i_b[22:0]};

  // Stage 1: partial products
  always_ff @(posedge i_clk) begin
    sign_r      <= i_a[31] ^ i_b[31];
    expo_r      <= {2'b00, i_a[30:23]} + {2'b00, i_b[30:23]};
    zero_r      <= zero_a || zero_b;
    inf_r       <= inf_a || inf_b;
    nan_r       <= nan_a || nan_b || (inf_a && zero_b) || (inf_b && zero_a);
    part_high_r <= man_a * man_b[23:12];
    part_low_r  <= man_a * man_b[11:0];
  end

  // Stage 2: sum the partial products
  logic        sign_2r;
  logic [ 9:0] expo_2r;
  logic        zero_2r;
  logic        inf_2r;
  logic        nan_2r;
  logic [47:0] product_2r;

  always_ff @(posedge i_clk) begin
    sign_2r    <= sign_r;
    expo_2r    <= expo_r;
    zero_2r    <= zero_r;
    inf_2r     <= inf_r;
    nan_2r     <= nan_r;
    product_2r <= {part_high_r, 12'b0} + 48'(part_low_r);
  end

  // Stage 3: normalize and round to nearest even
  logic        [23:0] keep;
  logic               round_bit;
  logic               sticky;
  logic        [24:0] mant;
  logic signed [10:0] expo;
  fp32_t              result;

  always_comb begin
    expo = $signed({1'b0, expo_2r}) - 11'sd127;
    if (product_2r[47]) begin
      keep      = product_2r[47:24];
      round_bit = product_2r[23];
      sticky    = |product_2r[22:0];
      expo      = expo + 11'sd1;
    end else begin
      keep      = product_2r[46:23];
      round_bit = product_2r[22];
      sticky    = |product_2r[21:0];
    end
    mant = {1'b0, keep} + 25'(round_bit && (sticky || keep[0]));
    if (mant[24]) begin
      mant = mant >> 1;
      expo = expo + 11'sd1;
    end
    if (nan_2r) result = FP_QNAN;
    else if (inf_2r) result = {sign_2r, 8'hff, 23'b0};
    else if (zero_2r || expo <= 0) result = {sign_2r, 31'b0};
    else if (expo >= 11'sd255) result = {sign_2r, 8'hff, 23'b0};
    else result = {sign_2r, expo[7:0], mant[22:0]};
  end

  always_ff @(posedge i_clk) begin
    o_p <= result;
  end

endmodule
