// Attention datapath types and helpers

package ty_attn_pkg;

  import ty_pta_pkg::*;

  // Softmax storage: two keys of eight heads a row
  localparam int unsigned SM_LANES = 2 * MAX_H;
  localparam int unsigned SM_ROWS = MAX_K / 2;
  localparam int unsigned SM_ROW_W = $clog2(SM_ROWS);
  localparam int unsigned SM_SLOTS = 4;
  localparam int unsigned SM_SLOT_W = $clog2(SM_SLOTS);
  localparam int unsigned KEY_IDX_W = $clog2(MAX_K);
  localparam int unsigned HEAD_W = $clog2(MAX_H);
  localparam int unsigned LOGIT_W = 22;
  localparam int unsigned DIFF_W = LOGIT_W + 1;

  // FP32 fields
  localparam int unsigned FP_EXP_W = 8;
  localparam int unsigned FP_MAN_W = 23;
  localparam logic [FP_EXP_W-1:0] FP_EXP_MAX = '1;
  localparam fp32_t FP_ONE = 32'h3f80_0000;
  localparam fp32_t FP_ZERO = 32'h0000_0000;
  localparam fp32_t FP_INF = 32'h7f80_0000;
  localparam fp32_t FP_QNAN = 32'h7fc0_0000;

  // Bias entries must stay below 2^100
  localparam logic [FP_EXP_W-1:0] BIAS_EXP_LIMIT = 8'd227;

  // Slot phases, in the order the engines advance them
  typedef enum logic [2:0] {
    PH_FREE   = 3'd0,
    PH_LOGITS = 3'd1,
    PH_REF    = 3'd2,
    PH_MAX    = 3'd3,
    PH_SUM    = 3'd4,
    PH_WEIGHT = 3'd5
  } phase_e;

  typedef logic signed [LOGIT_W-1:0] logit_t;

  // Row of the softmax store
  typedef logic [SM_LANES-1:0][31:0] sm_row_t;

  // Total order on FP32 values, with -0 equal to +0
  function automatic logic [31:0] fp_order(fp32_t x);
    if (x[30:0] == '0) return 32'h8000_0000;
    return x[31] ? ~x : {1'b1, x[30:0]};
  endfunction

  // Exact conversion of a small integer to FP32
  function automatic fp32_t fp_from_int(logic signed [DIFF_W-1:0] value);
    logic [DIFF_W-1:0] mag;
    logic [DIFF_W-1:0] norm;
    int unsigned       lead;
    fp32_t             result;
    mag  = value[DIFF_W-1] ? DIFF_W'(-value) : DIFF_W'(value);
    lead = 0;
    for (int i = 0; i < DIFF_W; i++) begin
      if (mag[i]) lead = i;
    end
    norm   = mag << (DIFF_W - 1 - lead);
    result = '0;
    if (mag != '0) begin
      result[31]    = value[DIFF_W-1];
      result[30:23] = 8'(127 + lead);
      result[22:0]  = 23'({norm[DIFF_W-2:0], {(24 - DIFF_W) {1'b0}}});
    end
    return result;
  endfunction

  // Round a positive Q1.32 fraction times 2^scale to FP32, flushing below
  // the normal range. The fraction is at least 0.25.
  function automatic fp32_t fp_round_q32(logic [32:0] frac, logic signed [9:0] scale);
    logic [32:0]       norm;
    logic signed [9:0] expo;
    logic [24:0]       mant;
    logic              round_bit;
    logic              sticky;
    if (frac[32]) begin
      norm = frac;
      expo = scale + 10'sd127;
    end else if (frac[31]) begin
      norm = frac << 1;
      expo = scale + 10'sd126;
    end else begin
      norm = frac << 2;
      expo = scale + 10'sd125;
    end
    round_bit = norm[8];
    sticky    = |norm[7:0];
    mant      = {1'b0, norm[32:9]} + 25'(round_bit && (sticky || norm[9]));
    if (mant[24]) begin
      mant = mant >> 1;
      expo = expo + 10'sd1;
    end
    if (expo <= 0) return FP_ZERO;
    if (expo >= 10'sd255) return FP_INF;
    return {1'b0, expo[7:0], mant[22:0]};
  endfunction

endpackage
