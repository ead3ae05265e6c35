// Paged KV cache types

package ty_kvc_pkg;
  import ty_pta_pkg::*;

  // Slot bookkeeping
  localparam int unsigned PIN_W = 6;
  localparam int unsigned NODE_W = SLOT_W + 1;
  localparam int unsigned FILL_W = $clog2(FILL_IDS);
  localparam int unsigned FILL_QUEUE_DEPTH = 8;
  localparam int unsigned FRONT = 2;
  localparam int unsigned UNLINK_DEPTH = 4;

  // Next-use keys: the bit length of the Morton distance and the three bits below its leading
  // one, then one key for a far use and one for no further use
  localparam int unsigned KEY_FRACTION_W = 3;
  localparam int unsigned KEY_LENGTH_CAP = 14;
  localparam int unsigned KEY_W = 4 + KEY_FRACTION_W;
  localparam int unsigned KEY_FAR = KEY_LENGTH_CAP << KEY_FRACTION_W;
  localparam int unsigned KEY_NONE = (KEY_LENGTH_CAP + 1) << KEY_FRACTION_W;
  localparam int unsigned NEAR_W = KEY_LENGTH_CAP - 1;
  localparam int unsigned HINT_SPAN = KVC_SLOTS < 8 ? KVC_SLOTS : 8;
  localparam int unsigned HINT_GROUPS = KVC_SLOTS / HINT_SPAN;

  // Cycles a gather waits on fill writes before new fills are held back
  localparam int unsigned GATHER_PATIENCE = 8;
  localparam int unsigned STARVE_W = $clog2(GATHER_PATIENCE + 1);

  // Groups, queries and page lists in flight
  localparam int unsigned GROUPS = 32;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned QUERIES = 32;
  localparam int unsigned QUERY_W = $clog2(QUERIES);
  localparam int unsigned LIST_ROWS = 512;
  localparam int unsigned LIST_ROW_W = $clog2(LIST_ROWS);
  localparam int unsigned LIST_BANK_ROWS = LIST_ROWS / 2;
  localparam int unsigned LIST_USED_W = LIST_ROW_W + 1;
  localparam int unsigned GROUP_ROWS_W = GROUP_PAGES_W;
  localparam int unsigned PENDING_GROUPS = 4;

  // KV banks and coordinate store
  localparam int unsigned BANK_GROUPS = 4;
  localparam int unsigned BANK_GROUP_W = 2;
  localparam int unsigned BANK_HALVES = 4;
  localparam int unsigned KV_BANKS = BANK_GROUPS * BANK_HALVES;
  localparam int unsigned KV_BANK_W = $clog2(KV_BANKS);
  localparam int unsigned KV_ROWS = 2 * KVC_SLOTS;
  localparam int unsigned KV_ROW_W = $clog2(KV_ROWS);
  localparam int unsigned COORD_HALVES = 2;
  localparam int unsigned ROW_BITS = 2 * AXI_DATA_W;
  localparam int unsigned SEL_STORE_DEPTH = 11;
  localparam int unsigned BEAT_CNT_W = 6;

  // Bank halves of a point
  localparam int unsigned HALF_K_LO = 0;
  localparam int unsigned HALF_V_LO = 2;

  typedef logic [ROW_BITS-1:0] row_t;

  // Page list entry as kept for a group
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [PAGE_CNT_W-1:0] use_count;
    logic [OFFSET_W-1:0]   off;
  } list_ent_t;

  typedef list_ent_t [1:0] list_row_t;

  // Page pair on its way to the tag array
  typedef struct packed {
    page_pair_t            pair;
    voxel_key_t            voxel;
    logic [LIST_ROW_W-1:0] row;
    logic [GROUP_W-1:0]    group;
  } lookup_t;

  // Write of one looked-up pair into the page lists
  typedef struct packed {
    logic [LIST_ROW_W-1:0] row;
    list_row_t             data;
    logic                  last;
    logic [GROUP_W-1:0]    group;
  } list_wr_t;

  // Miss handed to the fill engine
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    page_t                 page;
    logic [PAGE_CNT_W-1:0] count;
  } fill_req_t;

  // Fill beat written into the banks
  typedef struct packed {
    logic                 kv;
    logic [KV_BANK_W-1:0] bank;
    logic [KV_ROW_W-1:0]  row;
    logic                 half;
    logic [SLOT_W-1:0]    slot;
    beat_t                data;
  } fill_wr_t;

  // Point to gather
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [PAGE_POS_W-1:0] pos;
    logic [OFFSET_W-1:0]   off;
  } gather_ent_t;

  typedef struct packed {
    query_idx_t              qidx;
    logic [SEL_CNT_W-1:0]    n_sel;
    gather_ent_t [MAX_K-1:0] ent;
  } gather_job_t;

  // Selection kept for the V gather, which needs no offsets
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [PAGE_POS_W-1:0] pos;
  } kept_ent_t;

  typedef struct packed {
    query_idx_t            qidx;
    logic [SEL_CNT_W-1:0]  n_sel;
    kept_ent_t [MAX_K-1:0] ent;
  } kept_job_t;

  // Query waiting for its candidates
  typedef struct packed {
    query_t             query;
    logic               capped;
    logic               group_last;
    logic [GROUP_W-1:0] group;
  } query_ent_t;

  // Group as seen by the candidate walker
  typedef struct packed {
    query_t                   query;
    logic                     capped;
    logic [LIST_ROW_W-1:0]    start;
    logic [GROUP_PAGES_W-1:0] n_pages;
  } walk_t;

  // Bank group of position s in slot c, and its row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_GROUP_W-1:0] bank_group(logic [SLOT_W-1:0] slot,
                                                         logic [PAGE_POS_W-1:0] pos);
    return BANK_GROUP_W'(slot[1:0] + pos[1:0]);
  endfunction

  function automatic logic [KV_ROW_W-1:0] bank_row(logic [SLOT_W-1:0] slot,
                                                   logic [PAGE_POS_W-1:0] pos);
    return {slot, pos[2]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
