// Attention datapath types and helpers

package ty_attn_pkg;

  import ty_pta_pkg::*;

  // Softmax rows: two keys of eight heads, lane = key x MAX_H + head
  localparam int unsigned ROW_KEYS = 2;
  localparam int unsigned SM_LANES = ROW_KEYS * MAX_H;
  localparam int unsigned MAX_ROWS = MAX_K / ROW_KEYS;
  localparam int unsigned ROWS_W = $clog2(MAX_ROWS + 1);
  localparam int unsigned GROUP_CNT_W = $clog2(GATHER_POINTS + 1);
  localparam int unsigned LOGIT_W = 22;
  localparam int unsigned DIFF_W = LOGIT_W + 1;

  // Queue depths between the passes, in rows unless named otherwise
  localparam int unsigned GROUP_DEPTH = 8;
  localparam int unsigned LOGIT_DEPTH = 32;
  localparam int unsigned EXPO_DEPTH = 32;
  localparam int unsigned PROB_DEPTH = 48;
  localparam int unsigned WEIGHT_DEPTH = 32;
  localparam int unsigned SM_QUERIES = 8;
  localparam int unsigned RESULT_QUERIES = 2;

  // Cycles from a write to a large row queue until the word can be read
  localparam int unsigned ROW_QUEUE_LAT = 3;

  // K and V staging: two query buffers, key j in bank j mod 4
  localparam int unsigned STAGE_BUFS = 2;
  localparam int unsigned STAGE_ROWS = MAX_K / GATHER_POINTS;
  localparam int unsigned STAGE_ROW_W = $clog2(STAGE_ROWS);
  localparam int unsigned STAGE_CNT_W = $clog2(MAX_K + 1);
  localparam int unsigned PAIR_W = $clog2(MAX_ROWS);

  // FP32 fields
  localparam int unsigned FP_EXP_W = 8;
  localparam fp32_t FP_ZERO = 32'h0000_0000;
  localparam fp32_t FP_INF = 32'h7f80_0000;
  localparam fp32_t FP_QNAN = 32'h7fc0_0000;

  // Bias entries must stay below 2^100
  localparam logic [FP_EXP_W-1:0] BIAS_EXP_LIMIT = 8'd227;

  // Pipeline depths of the arithmetic units
  localparam int unsigned FP_ADD_LAT = 4;
  localparam int unsigned FP_MUL_LAT = 4;
  localparam int unsigned FP_EXP_LAT = 12;
  localparam int unsigned FP_RECIP_LAT = 9;

  typedef logic signed [LOGIT_W-1:0] logit_t;

  // Logits of up to four keys in selection order, from the packer
  typedef struct packed {
    query_idx_t                             qidx;
    logic                                   last;
    logic [GROUP_CNT_W-1:0]                 count;
    logic [GATHER_POINTS-1:0][OFFSET_W-1:0] off;
    logit_t [GATHER_POINTS-1:0][MAX_H-1:0]  logit;
  } sm_group_t;

  // One row of two keys
  typedef struct packed {
    logic                              last;
    logic [ROW_KEYS-1:0]               key_valid;
    logic [ROW_KEYS-1:0][OFFSET_W-1:0] off;
    logit_t [SM_LANES-1:0]             logit;
  } sm_lrow_t;

  typedef struct packed {
    logic                 last;
    logic [ROW_KEYS-1:0]  key_valid;
    fp32_t [SM_LANES-1:0] value;
  } sm_frow_t;

  typedef struct packed {
    logic                              last;
    logic [ROW_KEYS-1:0]               key_valid;
    logic [SM_LANES-1:0][WEIGHT_W-1:0] weight;
  } sm_wrow_t;

  // Per-query results handed from pass to pass
  typedef struct packed {
    query_idx_t         qidx;
    logic [ROWS_W-1:0]  rows;
    logit_t [MAX_H-1:0] logit;
    fp32_t [MAX_H-1:0]  bias;
  } sm_ref_t;

  typedef struct packed {
    query_idx_t        qidx;
    logic [ROWS_W-1:0] rows;
    fp32_t [MAX_H-1:0] value;
  } sm_head_t;

  typedef struct packed {
    query_idx_t                   qidx;
    logic [MAX_H-1:0][WSUM_W-1:0] wsum;
  } sm_wsum_t;

  // Q.K tag carried beside the MAC pipeline
  typedef struct packed {
    query_idx_t                             qidx;
    logic                                   last;
    logic [GROUP_CNT_W-1:0]                 count;
    logic [GATHER_POINTS-1:0][OFFSET_W-1:0] off;
  } qk_tag_t;

  // Finished query, all channels
  typedef struct packed {
    logic [MAX_H-1:0][WSUM_W-1:0] wsum;
    logic [MAX_C-1:0][ACC_W-1:0]  acc;
  } av_result_t;

  // Total order on FP32 values, with -0 equal to +0
  function automatic logic [31:0] fp_order(fp32_t x);
    if (x[30:0] == '0) return 32'h8000_0000;
    return x[31] ? ~x : {1'b1, x[30:0]};
  endfunction

  // fp_order(a) > fp_order(b), from the signs and a compare of the
  // magnitudes, so the sign bits drive few gates
  function automatic logic fp_greater(fp32_t a, fp32_t b);
    logic both_zero;
    both_zero = (a[30:0] == '0) && (b[30:0] == '0);
    case ({
      a[31], b[31]
    })
      2'b00:   return a[30:0] > b[30:0];
      2'b11:   return a[30:0] < b[30:0];
      2'b01:   return !both_zero;
      default: return 1'b0;
    endcase
  endfunction

  // Exact conversion of a small integer to FP32
  function automatic fp32_t fp_from_int(logic signed [DIFF_W-1:0] value);
    logic        [DIFF_W-1:0] mag;
    logic        [DIFF_W-2:0] norm;
    int unsigned              lead;
    fp32_t                    result;
    mag  = value[DIFF_W-1] ? DIFF_W'(-value) : DIFF_W'(value);
    lead = 0;
    for (int i = 0; i < DIFF_W; i++) begin
      if (mag[i]) lead = i;
    end
    norm   = (DIFF_W - 1)'(mag << (DIFF_W - 1 - lead));
    result = '0;
    if (mag != '0) begin
      result[31]    = value[DIFF_W-1];
      result[30:23] = 8'(127 + lead);
      result[22:0]  = 23'({norm, {(24 - DIFF_W) {1'b0}}});
    end
    return result;
  endfunction

  // Q1.32 fraction of the exp and reciprocal units, shifted so its leading
  // one sits in bit 32, with the biased exponent of the result
  typedef struct packed {
    logic [32:0]       frac;
    logic signed [9:0] expo;
  } fp_norm_t;

  // Normalize a positive Q1.32 fraction times 2^scale. The fraction is at
  // least 0.25.
  function automatic fp_norm_t fp_norm_q32(logic [32:0] frac, logic signed [9:0] scale);
    fp_norm_t result;
    if (frac[32]) begin
      result.frac = frac;
      result.expo = scale + 10'sd127;
    end else if (frac[31]) begin
      result.frac = frac << 1;
      result.expo = scale + 10'sd126;
    end else begin
      result.frac = frac << 2;
      result.expo = scale + 10'sd125;
    end
    return result;
  endfunction

  // Round a normalized fraction to FP32, flushing below the normal range
  function automatic fp32_t fp_round_norm(fp_norm_t value);
    logic signed [ 9:0] expo;
    logic        [24:0] mant;
    logic               round_bit;
    logic               sticky;
    expo      = value.expo;
    round_bit = value.frac[8];
    sticky    = |value.frac[7:0];
    mant      = {1'b0, value.frac[32:9]} + 25'(round_bit && (sticky || value.frac[9]));
    if (mant[24]) begin
      mant = mant >> 1;
      expo = expo + 10'sd1;
    end
    if (expo <= 0) return FP_ZERO;
    if (expo >= 10'sd255) return FP_INF;
    return {1'b0, expo[7:0], mant[22:0]};
  endfunction

endpackage
