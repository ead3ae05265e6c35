// Tychy-FPS shared types

package ty_fps_pkg;

  // Points and voxels
  localparam int unsigned COORD_W = 16;
  localparam int unsigned KEY_W = 3 * COORD_W;
  localparam int unsigned EDGE_W = 4;
  localparam int unsigned INDEX_W = 20;
  localparam int unsigned MAX_POINTS = (1 << INDEX_W) - 1;
  localparam int unsigned MAX_ENTRIES = 16384;
  localparam int unsigned SLOT_W = $clog2(MAX_ENTRIES);
  localparam int unsigned COUNT_W = INDEX_W;
  localparam int unsigned SUM_W = 36;
  localparam int unsigned DIST_W = 34;
  localparam int unsigned REC_DIST_W = 32;
  localparam logic [COORD_W:0] COORD_OFFSET = 17'd32768;

  typedef struct packed {
    logic signed [COORD_W-1:0] z;
    logic signed [COORD_W-1:0] y;
    logic signed [COORD_W-1:0] x;
  } point_t;

  // Hash table: two choice tables of 4,096 four-way buckets, each table in 16 banks by its low
  // bucket bits, and a stash in flops
  localparam int unsigned BUCKETS = 4096;
  localparam int unsigned BUCKET_W = $clog2(BUCKETS);
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned CHOICES = 2;
  localparam int unsigned HASH_BANKS = 16;
  localparam int unsigned HASH_BANK_W = $clog2(HASH_BANKS);
  localparam int unsigned HASH_ROWS = BUCKETS / HASH_BANKS;
  localparam int unsigned HASH_ROW_W = $clog2(HASH_ROWS);
  localparam int unsigned STASH = 16;
  localparam int unsigned STASH_W = $clog2(STASH);

  typedef struct packed {
    logic              valid;
    logic [KEY_W-1:0]  key;
    logic [SLOT_W-1:0] slot;
  } hash_entry_t;

  localparam int unsigned HASH_ENTRY_W = $bits(hash_entry_t);
  localparam int unsigned HASH_WORD_W = WAYS * HASH_ENTRY_W;

  // Bucket hash of each choice table. Bit i of the key flips the bucket bits set in row i of the
  // table's matrix, so the bucket is the XOR of the rows of the key's set bits. Row i of table t
  // is bits 11:0 of splitmix64(64 t + i).
  function automatic logic [63:0] splitmix64(input logic [63:0] seed);
    logic [63:0] z;
    z = seed + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [BUCKET_W-1:0] hash_row(input int unsigned choice, input int unsigned bit_index);
    logic [63:0] mixed;
    mixed = splitmix64(64'(64 * choice + bit_index));
    return mixed[BUCKET_W-1:0];
  endfunction

  // Point store: 16,384 entries in 32 banks of 256 words, two entries a word. Entry i sits in bank
  // i mod 32, word i / 64, and in the upper half of the word when bit 5 of i is set.
  localparam int unsigned STORE_BANKS = 32;
  localparam int unsigned STORE_BANK_W = $clog2(STORE_BANKS);
  localparam int unsigned STORE_ROWS = MAX_ENTRIES / (2 * STORE_BANKS);
  localparam int unsigned STORE_ROW_W = $clog2(STORE_ROWS);
  localparam int unsigned ENTRY_W = 128;
  localparam int unsigned STORE_WORD_W = 2 * ENTRY_W;
  localparam int unsigned LANES = 32;

  // Sampling entry
  typedef struct packed {
    logic [ENTRY_W-COORD_W*3-DIST_W-2:0] pad;
    logic                                taken;
    logic [DIST_W-1:0]                   distance;
    point_t                              point;
  } fps_entry_t;

  // Accumulation entry in MEAN mode; FIRST mode keeps the count in the same place and the first
  // point in bits 47:0
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [SUM_W-1:0]   sum_z;
    logic [SUM_W-1:0]   sum_y;
    logic [SUM_W-1:0]   sum_x;
  } acc_entry_t;

  localparam logic [DIST_W-1:0] DIST_MAX = '1;

  // Jobs
  typedef enum logic [1:0] {
    MODE_VOXEL        = 2'd0,
    MODE_SAMPLE       = 2'd1,
    MODE_VOXEL_SAMPLE = 2'd2,
    MODE_RESERVED     = 2'd3
  } mode_e;

  typedef enum logic [2:0] {
    PHASE_IDLE   = 3'd0,
    PHASE_CLEAR  = 3'd1,
    PHASE_READ   = 3'd2,
    PHASE_FINISH = 3'd3,
    PHASE_SAMPLE = 3'd4,
    PHASE_FLUSH  = 3'd5,
    PHASE_DRAIN  = 3'd6
  } phase_e;

  typedef enum logic [3:0] {
    ERR_NONE       = 4'd0,
    ERR_BAD_JOB    = 4'd1,
    ERR_VOXEL_FULL = 4'd2,
    ERR_READ       = 4'd3,
    ERR_WRITE      = 4'd4
  } err_e;

  localparam int unsigned AXI_ADDR_W = 40;

  // Job registers as software wrote them; ty_fps_ctl checks them at START
  typedef struct packed {
    mode_e                 mode;
    logic                  mean;
    logic [EDGE_W-1:0]     edge_exp;
    logic [7:0]            stride;
    logic [31:0]           count;
    logic [31:0]           start_index;
    logic [31:0]           samples;
    logic [AXI_ADDR_W-1:0] in_addr;
    logic [AXI_ADDR_W-1:0] vox_addr;
    logic [AXI_ADDR_W-1:0] smp_addr;
  } job_t;

  // Results of the last job
  typedef struct packed {
    logic [SLOT_W:0] voxels;
    logic [SLOT_W:0] samples;
    logic            short_flag;
  } result_t;

  // Per-cycle events behind the 32-bit counters
  typedef struct packed {
    logic [1:0] points;
    logic       vox_stall;
    logic       acc_stall;
    logic       rd_beat;
    logic       wr_beat;
  } cnt_evt_t;

  localparam int unsigned COUNTERS = 11;

  // Records: 16 bytes, one 128-bit beat each
  localparam int unsigned REC_W = 128;

  typedef struct packed {
    logic [31:0]        first_index;
    logic [31:0]        count;
    logic [15:0]        pad;
    point_t             point;
  } vox_rec_t;

  typedef struct packed {
    logic [REC_DIST_W-1:0] distance;
    logic [31:0]           index;
    logic [15:0]           pad;
    point_t                point;
  } smp_rec_t;

  typedef enum logic {
    REC_VOXEL  = 1'b0,
    REC_SAMPLE = 1'b1
  } rec_kind_e;

  // Unit streams
  // Input points, up to two a beat: lane 0 is point index, lane 1 is point index + 1
  typedef struct packed {
    logic [1:0]             valid;
    point_t [1:0]           point;
    logic [INDEX_W-1:0]     index;
    logic                   last;
  } pair_t;

  // Voxel pass to accumulation, one point a cycle
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic               first;
    point_t             point;
    logic [INDEX_W-1:0] index;
    logic               last;
  } vox_point_t;

  // Entries appended to the point store in index order, up to two a cycle
  typedef struct packed {
    logic [1:0]   valid;
    point_t [1:0] point;
    logic         last;
  } append_t;

  // Records to the writer
  typedef struct packed {
    logic [REC_W-1:0] data;
    logic             last;
  } rec_t;

  // AXI4 master
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BEATS = 16;
  localparam int unsigned AXI_OUTSTANDING = 8;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [AXI_ID_W-1:0] AXI_RD_ID = '0;
  localparam logic [AXI_ID_W-1:0] AXI_WR_ID = '0;

  // AXI4-Lite slave and register map
  localparam int unsigned LITE_ADDR_W = 12;
  localparam int unsigned LITE_DATA_W = 32;
  localparam logic [1:0] LITE_OKAY = 2'b00;
  localparam logic [1:0] LITE_SLVERR = 2'b10;

  localparam logic [LITE_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [LITE_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [LITE_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [LITE_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [LITE_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [LITE_ADDR_W-1:0] REG_MODE = 12'h020;
  localparam logic [LITE_ADDR_W-1:0] REG_COUNT = 12'h024;
  localparam logic [LITE_ADDR_W-1:0] REG_START_INDEX = 12'h028;
  localparam logic [LITE_ADDR_W-1:0] REG_SAMPLES = 12'h02C;
  localparam logic [LITE_ADDR_W-1:0] REG_IN_ADDR_LO = 12'h030;
  localparam logic [LITE_ADDR_W-1:0] REG_IN_ADDR_HI = 12'h034;
  localparam logic [LITE_ADDR_W-1:0] REG_VOX_ADDR_LO = 12'h038;
  localparam logic [LITE_ADDR_W-1:0] REG_VOX_ADDR_HI = 12'h03C;
  localparam logic [LITE_ADDR_W-1:0] REG_SMP_ADDR_LO = 12'h040;
  localparam logic [LITE_ADDR_W-1:0] REG_SMP_ADDR_HI = 12'h044;
  localparam logic [LITE_ADDR_W-1:0] REG_RES_VOXELS = 12'h050;
  localparam logic [LITE_ADDR_W-1:0] REG_RES_SAMPLES = 12'h054;
  localparam logic [LITE_ADDR_W-1:0] REG_RES_FLAGS = 12'h058;
  localparam logic [LITE_ADDR_W-1:0] REG_COUNTERS = 12'h080;

  localparam logic [LITE_DATA_W-1:0] BLOCK_ID = 32'h4650_0100;

  // Counters from REG_COUNTERS on, one word each
  typedef enum logic [3:0] {
    CNT_CLEAR_WAIT = 4'd0,
    CNT_READ       = 4'd1,
    CNT_FINISH     = 4'd2,
    CNT_SAMPLE     = 4'd3,
    CNT_FLUSH      = 4'd4,
    CNT_POINTS     = 4'd5,
    CNT_VOX_STALL  = 4'd6,
    CNT_ACC_STALL  = 4'd7,
    CNT_RD_BEATS   = 4'd8,
    CNT_WR_BEATS   = 4'd9,
    CNT_DRAIN      = 4'd10
  } counter_e;

endpackage
