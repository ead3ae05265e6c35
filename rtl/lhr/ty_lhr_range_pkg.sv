// Ranging pipeline types

package ty_lhr_range_pkg;

  import ty_lhr_pkg::*;

  // Sub-bin divider: dividend 129 p + q, divisor 2 p + 2 q, quotient u
  localparam int unsigned DIV_NUM_W = FILT_W + 8;
  localparam int unsigned DIV_DEN_W = FILT_W + 2;

  // Fixed points: u and t are in 1/64 bin and 1/64 TDC unit, the product of t is cut by 22 bits
  localparam int unsigned SUBBIN_FRAC = 6;
  localparam int unsigned SCALE_SHIFT = 22;
  localparam int unsigned TOF_W = TDC_W + SUBBIN_FRAC + 1;
  localparam int unsigned SCALED_W = TOF_W + RANGE_SCALE_W - SCALE_SHIFT;
  localparam logic [RANGE_W-1:0] RANGE_MAX = '1;

  // Q1.15 operands and the ambient level from the channel total
  localparam int unsigned TRIG_FRAC = 15;
  localparam int unsigned AMBIENT_SHIFT = 4;
  localparam int unsigned POINT_CNT_W = POINTS_W;

  // Point record word 0
  localparam int unsigned PT_X_LSB = 0;
  localparam int unsigned PT_Y_LSB = 16;
  localparam int unsigned PT_Z_LSB = 32;
  localparam int unsigned PT_INTENSITY_LSB = 48;

  // Column record words 0 and 1
  localparam int unsigned COL_NUMBER_LSB = 0;
  localparam int unsigned COL_AZIMUTH_LSB = 16;
  localparam int unsigned COL_SHOTS_LSB = 32;
  localparam int unsigned COL_POINTS_LSB = 48;
  localparam int unsigned COL_SATURATED_LSB = 0;
  localparam int unsigned COL_DROPPED_LSB = 16;

  localparam int unsigned WORD_W = RECORD_W / 2;

  // Fields of a return that reach its record unchanged
  typedef struct packed {
    logic                 column;
    logic [CHANNEL_W-1:0] channel;
    logic [RETURNS_W-1:0] rank;
    logic [BIN_W-1:0]     bin;
    logic [COUNT_W-1:0]   count;
  } ret_side_t;

  // Into the divider
  typedef struct packed {
    ret_side_t            side;
    logic [DIV_NUM_W-1:0] dividend;
    logic [DIV_DEN_W-1:0] divisor;
  } div_in_t;

  // After the divider
  typedef struct packed {
    ret_side_t           ret;
    logic [SUBBIN_W-1:0] subbin;
  } tof_side_t;

  // After the range
  typedef struct packed {
    tof_side_t          tof;
    logic [RANGE_W-1:0] range;
    logic               range_clip;
  } coord_side_t;

  // Into the coordinate stages, with the azimuth code of the return's channel
  typedef struct packed {
    coord_side_t     side;
    logic [AZ_W-1:0] azimuth;
  } coord_in_t;

endpackage
