// FP32 multiply, four stages

module ty_fp_mul
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  fp32_t i_a,
    input  fp32_t i_b,
    output logic  o_valid,
    output fp32_t o_p
);

  // The partial products are kept narrow, so each operand bit and each
  // digit of the multiplier drives few gates.
  localparam int unsigned COL_W = 12;
  localparam int unsigned ROW_W = 8;
  localparam int unsigned MUL_COLS = 2;
  localparam int unsigned MUL_ROWS = 3;
  localparam int unsigned PART_W = COL_W + ROW_W;

  // Subnormal inputs count as zero and results below the normal range
  // flush to zero. The attention operands never reach either range.
  logic                                          sign_r;
  logic [         9:0]                           expo_r;
  logic                                          zero_r;
  logic                                          inf_r;
  logic                                          nan_r;
  // Partial products of 12 by 8 bits, row j of man_b and column i of man_a
  logic [MUL_ROWS-1:0][MUL_COLS-1:0][PART_W-1:0] part_r;

  logic [        23:0]                           man_a;
  logic [        23:0]                           man_b;
  logic                                          zero_a;
  logic                                          zero_b;
  logic                                          inf_a;
  logic                                          inf_b;
  logic                                          nan_a;
  logic                                          nan_b;

  // Unpack
  assign zero_a = (i_a[30:23] == '0);
  assign zero_b = (i_b[30:23] == '0);
  assign inf_a  = (i_a[30:23] == '1) && (i_a[22:0] == '0);
  assign inf_b  = (i_b[30:23] == '1) && (i_b[22:0] == '0);
  assign nan_a  = (i_a[30:23] == '1) && (i_a[22:0] != '0);
  assign nan_b  = (i_b[30:23] == '1) && (i_b[22:0] != '0);
  assign man_a  = {1'b1, i_a[22:0]};
  assign man_b  = {1'b1, i_b[22:0]};

  // Track the stage valids. Data flops load only behind a valid, so idle
  // lanes hold their value.
  logic [FP_MUL_LAT-1:0] stage_valid;

  ty_valid_delay #(
      .DEPTH(FP_MUL_LAT)
  ) u_valid (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .o_stage_valid(stage_valid)
  );

  assign o_valid = stage_valid[FP_MUL_LAT-1];

  // Stage 1: partial products
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      sign_r <= i_a[31] ^ i_b[31];
      expo_r <= {2'b00, i_a[30:23]} + {2'b00, i_b[30:23]};
      zero_r <= zero_a || zero_b;
      inf_r  <= inf_a || inf_b;
      nan_r  <= nan_a || nan_b || (inf_a && zero_b) || (inf_b && zero_a);
      for (int j = 0; j < MUL_ROWS; j++) begin
        for (int i = 0; i < MUL_COLS; i++) begin
          part_r[j][i] <= man_a[COL_W*i+:COL_W] * man_b[ROW_W*j+:ROW_W];
        end
      end
    end
  end

  // Stage 2: sum the partial products
  logic        sign_2r;
  logic [ 9:0] expo_2r;
  logic        zero_2r;
  logic        inf_2r;
  logic        nan_2r;
  logic [47:0] product;
  logic [47:0] product_2r;

  always_comb begin
    product = '0;
    for (int j = 0; j < MUL_ROWS; j++) begin
      for (int i = 0; i < MUL_COLS; i++) begin
        product = product + (48'(part_r[j][i]) << (COL_W * i + ROW_W * j));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[0]) begin
      sign_2r    <= sign_r;
      expo_2r    <= expo_r;
      zero_2r    <= zero_r;
      inf_2r     <= inf_r;
      nan_2r     <= nan_r;
      product_2r <= product;
    end
  end

  // Stage 3: normalize
  logic        [23:0] keep;
  logic               round_bit;
  logic               sticky;
  logic signed [10:0] expo;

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
  end

  logic               sign_3r;
  logic signed [10:0] expo_3r;
  logic        [23:0] keep_3r;
  logic               round_bit_3r;
  logic               sticky_3r;
  logic               zero_3r;
  logic               inf_3r;
  logic               nan_3r;

  always_ff @(posedge i_clk) begin
    if (stage_valid[1]) begin
      sign_3r      <= sign_2r;
      expo_3r      <= expo;
      keep_3r      <= keep;
      round_bit_3r <= round_bit;
      sticky_3r    <= sticky;
      zero_3r      <= zero_2r;
      inf_3r       <= inf_2r;
      nan_3r       <= nan_2r;
    end
  end

  // Stage 4: round to nearest even
  logic        [24:0] mant;
  logic signed [10:0] expo_out;
  fp32_t              result;

  always_comb begin
    expo_out = expo_3r;
    mant     = {1'b0, keep_3r} + 25'(round_bit_3r && (sticky_3r || keep_3r[0]));
    if (mant[24]) begin
      mant     = mant >> 1;
      expo_out = expo_out + 11'sd1;
    end
    if (nan_3r) result = FP_QNAN;
    else if (inf_3r) result = {sign_3r, 8'hff, 23'b0};
    else if (zero_3r || expo_out <= 0) result = {sign_3r, 31'b0};
    else if (expo_out >= 11'sd255) result = {sign_3r, 8'hff, 23'b0};
    else result = {sign_3r, expo_out[7:0], mant[22:0]};
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[2]) o_p <= result;
  end

endmodule
