// Tychy-PTA shared types

package ty_pta_pkg;

  // AXI master
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 5;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_BEAT_BYTES = AXI_STRB_W;
  localparam int unsigned AXI_MAX_BEATS = 32;

  // AXI4-Lite slave
  localparam int unsigned LITE_ADDR_W = 12;
  localparam int unsigned LITE_DATA_W = 32;

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Points and voxels
  localparam int unsigned COORD_W = 16;
  localparam int unsigned POINT_IDX_W = 16;
  localparam int unsigned VOXEL_KEY_W = 3 * COORD_W;
  localparam int unsigned EDGE_W = 4;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned PAGE_W = 16;
  localparam int unsigned PAGE_POINTS = 8;
  localparam int unsigned PAGE_POS_W = 3;
  localparam int unsigned PAGE_CNT_W = 4;
  localparam logic [POINT_IDX_W-1:0] NO_POINT = '1;

  typedef logic signed [COORD_W-1:0] coord_t;
  typedef logic [POINT_IDX_W-1:0] point_idx_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    coord_t z;
    coord_t y;
    coord_t x;
  } voxel_key_t;

  // Hash table: banks by coordinate sum, two choice tables a bank,
  // each table split into sub-banks by its low row bits
  localparam int unsigned HASH_BANKS = 4;
  localparam int unsigned HASH_TABLES = 2;
  localparam int unsigned HASH_ROWS = 512;
  localparam int unsigned HASH_ROW_W = $clog2(HASH_ROWS);
  localparam int unsigned HASH_SUBS = 4;
  localparam int unsigned HASH_SUB_W = $clog2(HASH_SUBS);
  localparam int unsigned HASH_WAYS = 4;
  localparam int unsigned HASH_STASH = 16;
  localparam int unsigned HASH_ENTRIES = HASH_BANKS * HASH_TABLES * HASH_ROWS * HASH_WAYS;
  localparam int unsigned HASH_BUCKETS = HASH_BANKS * HASH_TABLES * HASH_ROWS;
  localparam int unsigned OCCUPANCY_W = $clog2(HASH_ENTRIES + HASH_STASH + 1);

  typedef struct packed {
    logic       valid;
    voxel_key_t key;
    page_t      base;
    count_t     count;
  } hash_entry_t;

  // Neighbors and candidates
  localparam int unsigned OFFSETS = 27;
  localparam int unsigned OFFSET_W = 5;
  localparam int unsigned MAX_CAND = 256;
  localparam int unsigned CAND_CNT_W = 9;
  localparam int unsigned MAX_GROUP_PAGES = 59;
  localparam int unsigned GROUP_PAGES_W = 6;
  localparam int unsigned LOOKAHEAD = 16;
  localparam int unsigned QUERY_IDX_W = 16;

  typedef logic [QUERY_IDX_W-1:0] query_idx_t;

  // Cache
  localparam int unsigned KVC_SLOTS = 128;
  localparam int unsigned SLOT_W = $clog2(KVC_SLOTS);
  localparam int unsigned FILL_IDS = 16;
  localparam int unsigned PAGE_BYTES = 1024;
  localparam int unsigned COORD_BLOCK_BYTES = 64;

  // Distances and selection
  localparam int unsigned DIST_LANES = 16;
  localparam int unsigned DIST_W = 35;
  localparam int unsigned SORT_KEY_W = DIST_W + POINT_IDX_W;
  localparam int unsigned MAX_K = 32;
  localparam int unsigned SEL_CNT_W = 6;
  localparam logic [SORT_KEY_W-1:0] KEY_INVALID = '1;

  // Attention
  localparam int unsigned MAX_C = 64;
  localparam int unsigned MAX_H = 8;
  localparam int unsigned MAC_LANES = 256;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned WSUM_W = 24;
  localparam int unsigned GATHER_POINTS = 4;
  localparam int unsigned VALUE_LANES = 16;

  typedef logic signed [7:0] int8_t;
  typedef logic [31:0] fp32_t;
  typedef logic [15:0] bf16_t;

  // Descriptor opcodes, flags and status
  localparam int unsigned DESC_BYTES = 128;
  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned DESC_STATUS_BEAT = DESC_BEATS - 1;

  typedef enum logic [3:0] {
    OP_BUILD = 4'd1,
    OP_ATTN  = 4'd2
  } opcode_e;

  typedef enum logic [7:0] {
    ERR_NONE       = 8'd0,
    ERR_DESC       = 8'd1,
    ERR_NO_TABLE   = 8'd2,
    ERR_TABLE_FULL = 8'd3,
    ERR_POOL_FULL  = 8'd4,
    ERR_BUS        = 8'd5,
    ERR_ABORTED    = 8'd6
  } error_e;

  // Descriptor word 0
  localparam int unsigned DW0_OPCODE_LSB = 0;
  localparam int unsigned DW0_IRQ = 8;
  localparam int unsigned DW0_WAIT = 9;
  localparam int unsigned DW0_BIAS = 10;
  localparam int unsigned DW0_RADIUS = 11;
  localparam int unsigned DW0_K_LSB = 16;
  localparam int unsigned DW0_C_LSB = 20;
  localparam int unsigned DW0_H_LSB = 24;

  // Descriptor word indices
  localparam int unsigned DW_CTRL = 0;
  localparam int unsigned DW_COUNT = 1;
  localparam int unsigned DW_SRC = 2;
  localparam int unsigned DW_AUX = 4;
  localparam int unsigned DW_COORD = 6;
  localparam int unsigned DW_KV = 8;
  localparam int unsigned DW_OUT = 10;
  localparam int unsigned DW_BIAS = 12;
  localparam int unsigned DW_POOL_RADIUS = 14;
  localparam int unsigned DW_OUT_SCALE = 15;
  localparam int unsigned DW_HEAD_SCALE = 16;
  localparam int unsigned DW_STATUS = 24;

  // Job configuration, latched from the descriptor by ty_cmd
  typedef struct packed {
    opcode_e                opcode;
    logic                   irq;
    logic                   bias_on;
    logic                   radius_on;
    logic [1:0]             k_log2_div8;
    logic [2:0]             c_log2;
    logic [1:0]             h_log2;
    logic [15:0]            count;
    logic [EDGE_W-1:0]      edge_exp;
    addr_t                  src_addr;
    addr_t                  aux_addr;
    addr_t                  coord_addr;
    addr_t                  kv_addr;
    addr_t                  out_addr;
    addr_t                  bias_addr;
    logic [PAGE_W-1:0]      pool_pages;
    logic [31:0]            radius_sq;
    fp32_t                  out_scale;
    fp32_t [MAX_H-1:0]      head_scale;
  } job_cfg_t;

  // Read clients of the AXI master; each owns a fixed ID range
  typedef enum int unsigned {
    RD_CMD    = 0,
    RD_POINTS = 1,
    RD_RANKS  = 2,
    RD_QUERY  = 3,
    RD_QROW   = 4,
    RD_BIAS   = 5,
    RD_FILL   = 6
  } rd_client_e;
  localparam int unsigned RD_CLIENTS = 7;
  localparam int unsigned RD_SUBID_W = 4;

  // Write clients
  typedef enum int unsigned {
    WR_STATUS = 0,
    WR_SLOT   = 1,
    WR_COORD  = 2,
    WR_OUT    = 3
  } wr_client_e;
  localparam int unsigned WR_CLIENTS = 4;
  localparam int unsigned WR_MAX_BEATS = 8;

  // Read ID base and count per client
  function automatic logic [AXI_ID_W-1:0] rd_id_base(int unsigned client);
    return (client == RD_FILL) ? AXI_ID_W'(16) : AXI_ID_W'(client);
  endfunction

  function automatic int unsigned rd_id_count(int unsigned client);
    return (client == RD_FILL) ? FILL_IDS : 1;
  endfunction

  typedef struct packed {
    addr_t                 addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [RD_SUBID_W-1:0] sub_id;
  } rd_req_t;

  typedef struct packed {
    beat_t                 data;
    logic [RD_SUBID_W-1:0] sub_id;
    logic                  last;
    logic                  err;
  } rd_beat_t;

  typedef struct packed {
    addr_t                addr;
    logic [AXI_LEN_W-1:0] len;
  } wr_req_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } wr_beat_t;

  // Build: hash requests from ty_build
  typedef enum logic {
    HOP_INSERT = 1'b0,
    HOP_PLACE  = 1'b1
  } hash_op_e;

  typedef struct packed {
    hash_op_e   op;
    voxel_key_t key;
  } hash_req_t;

  // Attention: query stream from ty_qry
  typedef struct packed {
    query_idx_t qidx;
    coord_t     z;
    coord_t     y;
    coord_t     x;
  } query_t;

  typedef struct packed {
    query_idx_t                qidx;
    logic [MAX_C-1:0][7:0]     q;
  } qrow_t;

  // Expansion output, one a query
  typedef struct packed {
    query_t                   query;
    logic                     group_first;
    logic                     group_last;
    logic [GROUP_PAGES_W-1:0] n_pages;
    logic                     capped;
  } exp_query_t;

  // A page entry of a voxel group
  typedef struct packed {
    logic [OFFSET_W-1:0]   off;
    page_t                 page;
    logic [PAGE_CNT_W-1:0] page_count;
    logic [PAGE_CNT_W-1:0] use_count;
  } page_ent_t;

  typedef struct packed {
    logic [1:0]      valid;
    page_ent_t [1:0] ent;
    logic            last;
  } page_pair_t;

  // Candidate from the coordinate store
  typedef struct packed {
    logic                  valid;
    coord_t                z;
    coord_t                y;
    coord_t                x;
    point_idx_t            idx;
    logic [SLOT_W-1:0]     slot;
    logic [PAGE_POS_W-1:0] pos;
    logic [OFFSET_W-1:0]   off;
  } cand_t;

  typedef struct packed {
    query_t                     query;
    logic                       first;
    logic                       last;
    logic                       capped;
    cand_t [DIST_LANES-1:0]     cand;
  } cand_blk_t;

  // Sort entry: key {distance, point index}, then where the point lives
  typedef struct packed {
    logic [SORT_KEY_W-1:0] key;
    logic [SLOT_W-1:0]     slot;
    logic [PAGE_POS_W-1:0] pos;
    logic [OFFSET_W-1:0]   off;
  } sort_ent_t;

  typedef struct packed {
    query_idx_t                 qidx;
    logic                       first;
    logic                       last;
    logic                       capped;
    sort_ent_t [DIST_LANES-1:0] ent;
  } dist_blk_t;

  // Result of the selector, one a query
  typedef struct packed {
    query_idx_t            qidx;
    logic [CAND_CNT_W-1:0] found;
    logic [SEL_CNT_W-1:0]  n_sel;
    logic                  capped;
    sort_ent_t [MAX_K-1:0] sel;
  } sel_t;

  // Gathered K or V rows, up to four points a beat
  typedef struct packed {
    query_idx_t                            qidx;
    logic                                  first;
    logic                                  last;
    logic [GATHER_POINTS-1:0]              valid;
    logic [GATHER_POINTS-1:0][OFFSET_W-1:0] off;
    logic [GATHER_POINTS-1:0][MAX_C-1:0][7:0] row;
  } kv_beat_t;

  // Record header and index list, from the selector to ty_out
  localparam int unsigned FLAG_CAP = 0;
  localparam int unsigned FLAG_FEW = 1;
  localparam int unsigned FLAG_NONE = 2;

  typedef struct packed {
    query_idx_t                     qidx;
    logic [CAND_CNT_W-1:0]          found;
    logic [SEL_CNT_W-1:0]           n_sel;
    logic [2:0]                     flags;
    logic [MAX_K-1:0][POINT_IDX_W-1:0] idx;
  } rec_meta_t;

  // A.V result, sixteen channels a beat
  typedef struct packed {
    logic                                 first;
    logic                                 last;
    logic [MAX_H-1:0][WSUM_W-1:0]         wsum;
    logic signed [VALUE_LANES-1:0][ACC_W-1:0] acc;
  } attn_res_t;

  // Performance events, one pulse a cycle each
  typedef struct packed {
    logic query_done;
    logic page_fetch;
    logic coord_fetch;
    logic mac_busy;
    logic capped;
    logic insert_stall;
  } perf_evt_t;

  // Registers to the command processor
  localparam int unsigned RING_LOG2_W = 4;

  typedef struct packed {
    logic                   enable;
    logic                   abort;
    logic                   resume;
    addr_t                  ring_base;
    logic [RING_LOG2_W-1:0] ring_log2;
    logic [31:0]            tail;
    logic [31:0]            release_count;
  } ring_ctrl_t;

  // Command processor to the registers; set_done and set_error are pulses
  typedef struct packed {
    logic [31:0] head;
    logic        busy;
    logic        halted;
    logic        table_valid;
    logic        set_done;
    logic        set_error;
    error_e      err_code;
    logic [31:0] err_head;
    logic        status_failed;
  } ring_stat_t;

  // Derived sizes
  function automatic int unsigned k_of(logic [1:0] k_log2_div8);
    return 8 << k_log2_div8;
  endfunction

endpackage
