// Output writer types

package ty_out_pkg;

  import ty_pta_pkg::*;

  localparam int unsigned SIG_W = 24;
  localparam int unsigned MAG_W = ACC_W;
  localparam int unsigned HALF_W = MAG_W / 2;
  localparam int unsigned PARTIAL_W = HALF_W + SIG_W;
  localparam int unsigned PRODUCT_W = MAG_W + SIG_W;
  localparam int unsigned SHIFT_W = $clog2(PRODUCT_W);
  localparam int unsigned EXP_W = 10;
  localparam int unsigned BF16_MANT_W = 7;
  localparam int unsigned FP32_MANT_W = 23;
  localparam int unsigned FP32_EXP_W = 8;
  localparam int unsigned VALUE_DEPTH = 8;
  localparam int unsigned VALUE_CREDIT_W = $clog2(VALUE_DEPTH + 1);
  localparam int unsigned RECORD_BEAT_W = 3;
  localparam int unsigned RECORD_SHIFT = 8;
  localparam int unsigned IDX_PER_BEAT = AXI_DATA_W / POINT_IDX_W;
  localparam int unsigned BF16_PER_BEAT = AXI_DATA_W / 16;

  // BF16 exponent is the scale exponent plus this offset less the product's leading zeros. The
  // offset is the top product bit less the 23 fraction bits and the 16 of the 2^-16 factor.
  localparam int signed EXP_OFFSET = (PRODUCT_W - 1) - FP32_MANT_W - 16;

  typedef struct packed {
    logic first;
    logic last;
    logic [MAX_H-1:0][WSUM_W-1:0] wsum;
  } beat_side_t;

  typedef struct packed {
    logic             sign;
    logic             zero;
    logic [MAG_W-1:0] mag;
  } lane_abs_t;

  typedef struct packed {
    logic                 sign;
    logic                 zero;
    logic [PARTIAL_W-1:0] high;
    logic [PARTIAL_W-1:0] low;
  } lane_partial_t;

  typedef struct packed {
    logic                 sign;
    logic                 zero;
    logic [PRODUCT_W-1:0] exact;
  } lane_product_t;

  typedef struct packed {
    logic                 sign;
    logic                 zero;
    logic [SHIFT_W-1:0]   lead;
    logic [PRODUCT_W-1:0] exact;
  } lane_count_t;

  typedef struct packed {
    logic                 sign;
    logic                 zero;
    logic [SHIFT_W-1:0]   lead;
    logic [PRODUCT_W-1:0] norm;
  } lane_norm_t;

  typedef struct packed {
    beat_side_t side;
    beat_t      data;
  } value_beat_t;

endpackage
