// Tychy-LHR shared types

package ty_lhr_pkg;

  // Channels, lanes and histograms
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_CHANNELS = 4;
  localparam int unsigned CHANNELS = LANES * LANE_CHANNELS;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned LANE_CH_W = $clog2(LANE_CHANNELS);
  localparam int unsigned CHANNEL_W = $clog2(CHANNELS);
  localparam int unsigned BINS = 1024;
  localparam int unsigned BIN_W = $clog2(BINS);
  localparam int unsigned COUNT_W = 10;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int unsigned TOTAL_W = 20;
  localparam int unsigned RETURNS = 4;
  localparam int unsigned RETURNS_W = $clog2(RETURNS);
  localparam int unsigned NUM_RETURNS_W = $clog2(RETURNS + 1);
  localparam int unsigned BUFFERS = 2;

  // Histogram words: four bins of one channel, words of a lane in {channel, bin[9:2]} order
  localparam int unsigned WORD_BINS = 4;
  localparam int unsigned WORD_BIN_W = $clog2(WORD_BINS);
  localparam int unsigned HIST_WORD_W = WORD_BINS * COUNT_W;
  localparam int unsigned HIST_WORDS = LANE_CHANNELS * BINS / WORD_BINS;
  localparam int unsigned HIST_ADDR_W = $clog2(HIST_WORDS);

  // Lane-local bin index {channel within lane, bin}
  localparam int unsigned LANE_BIN_W = LANE_CH_W + BIN_W;

  // Event port
  localparam int unsigned TDC_W = 14;
  localparam int unsigned SLOT_W = 1 + LANE_CH_W + TDC_W;
  localparam int unsigned EVT_DATA_W = LANES * SLOT_W;
  localparam int unsigned AZ_W = 12;

  typedef enum logic [1:0] {
    EVT_EVENTS   = 2'd0,
    EVT_SHOT     = 2'd1,
    EVT_COLUMN   = 2'd2,
    EVT_RESERVED = 2'd3
  } evt_kind_e;

  typedef struct packed {
    logic                 valid;
    logic [LANE_CH_W-1:0] channel;
    logic [TDC_W-1:0]     code;
  } evt_slot_t;

  // Filter, threshold and interpolation
  localparam int unsigned TAPS = 7;
  localparam int unsigned TAP_HALF = 3;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned FILT_W = 21;
  localparam int unsigned AMBIENT_W = 16;
  localparam int unsigned THR_K_W = 8;
  localparam int unsigned THR_FLOOR_W = 16;
  localparam int unsigned THR_W = 23;
  localparam int unsigned SUBBIN_W = 7;
  localparam int unsigned BIN_SHIFT_W = 2;

  // Range and coordinates
  localparam int unsigned RANGE_W = 18;
  localparam int unsigned RANGE_SCALE_W = 24;
  localparam int unsigned RANGE_OFFSET_W = 16;
  localparam int unsigned TRIG_W = 16;
  localparam int unsigned OUT_SHIFT_W = 3;
  localparam int unsigned COORD_W = 16;
  localparam int unsigned INTENSITY_W = 16;

  // Column metadata
  localparam int unsigned COLUMN_NUM_W = 16;
  localparam int unsigned SHOT_W = 16;
  localparam int unsigned DROP_W = 16;
  localparam int unsigned POINTS_W = 16;

  // AXI write master
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BEATS = 16;
  localparam int unsigned AXI_OUTSTANDING = 4;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // AXI4-Lite slave
  localparam int unsigned LITE_ADDR_W = 12;
  localparam int unsigned LITE_DATA_W = 32;

  // Ring
  localparam int unsigned RING_SIZE_W = 5;
  localparam int unsigned RING_SIZE_MIN = 8;
  localparam int unsigned RING_SIZE_MAX = 20;
  localparam int unsigned RING_INDEX_W = 32;
  localparam int unsigned RECORD_W = 128;
  localparam int unsigned RECORD_BYTES = RECORD_W / 8;
  localparam int unsigned BURST_RECORDS = 8;
  localparam int unsigned PAGE_SHIFT = 12;

  // Register offsets
  localparam logic [LITE_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [LITE_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [LITE_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [LITE_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [LITE_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [LITE_ADDR_W-1:0] REG_ERR_INDEX = 12'h014;
  localparam logic [LITE_ADDR_W-1:0] REG_CHAN_ENABLE = 12'h020;
  localparam logic [LITE_ADDR_W-1:0] REG_GATE_START = 12'h024;
  localparam logic [LITE_ADDR_W-1:0] REG_BIN_SHIFT = 12'h028;
  localparam logic [LITE_ADDR_W-1:0] REG_NUM_RETURNS = 12'h02C;
  localparam logic [LITE_ADDR_W-1:0] REG_WEIGHT_LO = 12'h030;
  localparam logic [LITE_ADDR_W-1:0] REG_WEIGHT_HI = 12'h034;
  localparam logic [LITE_ADDR_W-1:0] REG_THR_K = 12'h038;
  localparam logic [LITE_ADDR_W-1:0] REG_THR_FLOOR = 12'h03C;
  localparam logic [LITE_ADDR_W-1:0] REG_RANGE_SCALE = 12'h040;
  localparam logic [LITE_ADDR_W-1:0] REG_OUT_SHIFT = 12'h044;
  localparam logic [LITE_ADDR_W-1:0] REG_RING_BASE_LO = 12'h050;
  localparam logic [LITE_ADDR_W-1:0] REG_RING_BASE_HI = 12'h054;
  localparam logic [LITE_ADDR_W-1:0] REG_RING_SIZE = 12'h058;
  localparam logic [LITE_ADDR_W-1:0] REG_RING_WR = 12'h05C;
  localparam logic [LITE_ADDR_W-1:0] REG_RING_RD = 12'h060;
  localparam logic [LITE_ADDR_W-1:0] REG_COUNTERS = 12'h080;
  localparam logic [LITE_ADDR_W-1:0] REG_CHAN_TABLE = 12'h100;

  localparam logic [LITE_DATA_W-1:0] BLOCK_ID = 32'h4C48_0100;

  // Counters in register order from REG_COUNTERS
  typedef enum logic [3:0] {
    CNT_EVT_TAKEN    = 4'd0,
    CNT_EVT_GATED    = 4'd1,
    CNT_EVT_LOST     = 4'd2,
    CNT_SHOTS        = 4'd3,
    CNT_COLUMNS      = 4'd4,
    CNT_DROPPED      = 4'd5,
    CNT_POINTS       = 4'd6,
    CNT_SAT_CHANNELS = 4'd7,
    CNT_RING_WAIT    = 4'd8
  } counter_e;
  localparam int unsigned COUNTERS = 9;

  // Per-cycle counter increments from the units
  localparam int unsigned EVT_COUNT_W = $clog2(LANES + 1);
  localparam int unsigned SAT_COUNT_W = $clog2(CHANNELS + 1);

  typedef struct packed {
    logic [EVT_COUNT_W-1:0] evt_taken;
    logic [EVT_COUNT_W-1:0] evt_gated;
    logic [EVT_COUNT_W-1:0] evt_lost;
    logic                   shot;
    logic                   column;
    logic                   dropped;
    logic                   point;
    logic [SAT_COUNT_W-1:0] sat_channels;
    logic                   ring_wait;
  } cnt_evt_t;

  // Channel table entry
  typedef struct packed {
    logic signed [RANGE_OFFSET_W-1:0] range_offset;
    logic [AZ_W-1:0]                  az_offset;
    logic signed [TRIG_W-1:0]         cos_el;
    logic signed [TRIG_W-1:0]         sin_el;
  } chan_cfg_t;

  // Configuration, static while ENABLE is set
  typedef struct packed {
    logic [CHANNELS-1:0]            chan_enable;
    logic [TDC_W-1:0]               gate_start;
    logic [BIN_SHIFT_W-1:0]         bin_shift;
    logic [NUM_RETURNS_W-1:0]       num_returns;
    logic [TAPS-1:0][WEIGHT_W-1:0]  weight;
    logic [THR_K_W-1:0]             thr_k;
    logic [THR_FLOOR_W-1:0]         thr_floor;
    logic [RANGE_SCALE_W-1:0]       range_scale;
    logic [OUT_SHIFT_W-1:0]         out_shift;
    logic [AXI_ADDR_W-1:PAGE_SHIFT] ring_base;
    logic [RING_SIZE_W-1:0]         ring_size;
    chan_cfg_t [CHANNELS-1:0]       chan;
  } cfg_t;

  // Column metadata, from ingest at the start of the column's process pass
  typedef struct packed {
    logic [COLUMN_NUM_W-1:0]          number;
    logic [AZ_W-1:0]                  azimuth;
    logic [SHOT_W-1:0]                shots;
    logic [DROP_W-1:0]                dropped;
    logic [CHANNELS-1:0]              saturated;
    logic [CHANNELS-1:0][TOTAL_W-1:0] total;
  } col_meta_t;

  // Return of one lane to the ranging unit, or the lane's end mark for the column
  typedef struct packed {
    logic                 end_mark;
    logic [LANE_CH_W-1:0] channel;
    logic [RETURNS_W-1:0] rank;
    logic [BIN_W-1:0]     bin;
    logic [FILT_W-1:0]    f_prev;
    logic [FILT_W-1:0]    f_peak;
    logic [FILT_W-1:0]    f_next;
    logic [COUNT_W-1:0]   count;
  } ret_t;

  // Record to the writer: two 64-bit words, and whether it closes a column
  typedef struct packed {
    logic                column;
    logic [RECORD_W-1:0] data;
  } rec_t;

  // Record type field, bits 127:126
  localparam logic [1:0] REC_POINT = 2'd0;
  localparam logic [1:0] REC_COLUMN = 2'd1;

  // Point record word 1 fields
  localparam int unsigned PT_RANGE_LSB = 0;
  localparam int unsigned PT_CHANNEL_LSB = 18;
  localparam int unsigned PT_RANK_LSB = 22;
  localparam int unsigned PT_AMBIENT_LSB = 24;
  localparam int unsigned PT_BIN_LSB = 40;
  localparam int unsigned PT_SUBBIN_LSB = 50;
  localparam int unsigned PT_SAT_BIT = 57;
  localparam int unsigned PT_RANGE_CLIP_BIT = 58;
  localparam int unsigned PT_COORD_CLIP_BIT = 59;
  localparam int unsigned REC_TYPE_LSB = 62;

  // Status from the writer to the registers
  typedef struct packed {
    logic [RING_INDEX_W-1:0] wr_index;
    logic                    col_done;
    logic                    error;
    logic [1:0]              error_resp;
    logic                    busy;
  } wr_stat_t;

endpackage
