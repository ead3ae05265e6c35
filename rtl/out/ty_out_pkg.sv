// Output writer types

package ty_out_pkg;

  import ty_pta_pkg::*;

  localparam int unsigned SIG_W = 24;
  localparam int unsigned MAG_W = ACC_W;
  localparam int unsigned PRODUCT_W = MAG_W + SIG_W;
  localparam int unsigned LOW_W = PRODUCT_W / 2;
  localparam int unsigned HIGH_W = PRODUCT_W - LOW_W;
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
    logic [PRODUCT_W-1:0] sum_row;
    logic [PRODUCT_W-1:0] carry_row;
  } lane_partial_t;

  typedef struct packed {
    logic              sign;
    logic              zero;
    logic              low_carry;
    logic [LOW_W-1:0]  low;
    logic [HIGH_W-1:0] high_sum;
    logic [HIGH_W-1:0] high_carry;
  } lane_split_t;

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

  // Rows left after LEVEL levels of 3:2 carry-save compressors on ROWS rows
  function automatic int unsigned csa_rows(int unsigned rows, int unsigned level);
    int unsigned count = rows;
    for (int unsigned step = 0; step < level; step++) count = 2 * (count / 3) + count % 3;
    return count;
  endfunction

  function automatic int unsigned csa_levels(int unsigned rows);
    int unsigned level = 0;
    while (csa_rows(rows, level) > 2) level++;
    return level;
  endfunction

  localparam int unsigned CSA_LEVELS = csa_levels(MAG_W);

  // Multiply a magnitude by a significand and leave the carries unresolved. Live rows stay at the
  // front of the array, so each level compresses the same triples whatever the row count.
  function automatic logic [1:0][PRODUCT_W-1:0] csa_multiply(logic [MAG_W-1:0] mag,
                                                             logic [SIG_W-1:0] sig);
    logic [PRODUCT_W-1:0] rows[MAG_W];
    logic [PRODUCT_W-1:0] next[MAG_W];

    for (int bit_pos = 0; bit_pos < MAG_W; bit_pos++) begin
      rows[bit_pos] = mag[bit_pos] ? (PRODUCT_W'(sig) << bit_pos) : '0;
    end

    for (int level = 0; level < CSA_LEVELS; level++) begin
      for (int row = 0; row < MAG_W; row++) next[row] = '0;
      for (int group = 0; group < MAG_W / 3; group++) begin
        next[2*group] = rows[3*group] ^ rows[3*group+1] ^ rows[3*group+2];
        next[2*group+1] = ((rows[3*group] & rows[3*group+1]) | (rows[3*group] & rows[3*group+2]) |
                           (rows[3*group+1] & rows[3*group+2])) << 1;
      end
      for (int rest = 3 * (MAG_W / 3); rest < MAG_W; rest++) begin
        next[2*(MAG_W/3)+rest-3*(MAG_W/3)] = rows[rest];
      end
      rows = next;
    end

    return {rows[1], rows[0]};
  endfunction

endpackage
