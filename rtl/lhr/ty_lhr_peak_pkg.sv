// Tychy-LHR peak detection types

package ty_lhr_peak_pkg;
  import ty_lhr_pkg::*;

  // Filter products and sums
  localparam int unsigned PRODUCT_W = WEIGHT_W + COUNT_W;
  localparam int unsigned HALF_SUM_W = PRODUCT_W + 2;

  // Threshold arithmetic
  localparam int unsigned WEIGHT_SUM_W = WEIGHT_W + $clog2(TAPS);
  localparam int unsigned AMBIENT_SHIFT = 4;
  localparam int unsigned SCALED_SHIFT = 6;
  localparam int unsigned SCALED_W = AMBIENT_W + WEIGHT_SUM_W;
  localparam int unsigned FILT_AMBIENT_W = SCALED_W - SCALED_SHIFT;
  localparam int unsigned ROOT_W = (FILT_AMBIENT_W + 1) / 2;
  localparam int unsigned RADICAND_W = 2 * ROOT_W;
  localparam int unsigned REMAINDER_W = ROOT_W + 1;
  localparam int unsigned NOISE_W = THR_K_W + ROOT_W;
  localparam int unsigned NOISE_SHIFT = 4;
  localparam int unsigned ROOT_STEP_W = $clog2(ROOT_W);

  // Bubbles that push the last bins of a pass through the filter
  localparam int unsigned FLUSH_BUBBLES = TAPS - TAP_HALF;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_BUBBLES + 1);

  // Return FIFO to the ranging unit
  localparam int unsigned RET_FIFO_DEPTH = 4;
  localparam int unsigned RET_COUNT_W = $clog2(RET_FIFO_DEPTH + 1);
  localparam int unsigned KEEP_COUNT_W = $clog2(RETURNS + 1);

  // Position of one bin in the lane's stream
  typedef struct packed {
    logic                 valid;
    logic [LANE_CH_W-1:0] channel;
    logic [BIN_W-1:0]     bin;
  } tag_t;

  // One bin with its three filtered values, a peak candidate
  typedef struct packed {
    logic [LANE_CH_W-1:0] channel;
    logic [BIN_W-1:0]     bin;
    logic [COUNT_W-1:0]   count;
    logic [FILT_W-1:0]    f_prev;
    logic [FILT_W-1:0]    f_peak;
    logic [FILT_W-1:0]    f_next;
  } cand_t;

endpackage
