// Hash table unit types

package ty_hash_pkg;
  import ty_pta_pkg::*;
  import ty_hash_rows_pkg::*;

  // Storage shape
  localparam int unsigned BANK_W = $clog2(HASH_BANKS);
  localparam int unsigned BUCKET_W = $clog2(HASH_BUCKETS);
  localparam int unsigned RAMS = HASH_BANKS * HASH_TABLES * HASH_SUBS;
  localparam int unsigned RAM_W = $clog2(RAMS);
  localparam int unsigned RAM_ROWS = HASH_ROWS / HASH_SUBS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_ROWS);
  localparam int unsigned WAY_W = $clog2(HASH_WAYS);
  localparam int unsigned WAY_CNT_W = $clog2(HASH_WAYS + 1);
  localparam int unsigned STASH_W = $clog2(HASH_STASH);
  localparam int unsigned STASH_CNT_W = $clog2(HASH_STASH + 1);

  // Page arithmetic: one voxel of 65,535 points needs 8,192 pages
  localparam int unsigned CHAIN_W = COUNT_W - PAGE_POS_W + 1;
  localparam int unsigned TOTAL_W = PAGE_W + 1;

  // Expansion schedule: one lane a bank class, seven issue cycles a group
  localparam int unsigned LANES = HASH_BANKS;
  localparam int unsigned ISSUE_CYCLES = 7;
  localparam int unsigned ISSUE_W = $clog2(ISSUE_CYCLES);

  typedef logic [HASH_ROW_W-1:0] row_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BUCKET_W-1:0] bucket_idx_t;
  typedef logic [RAM_W-1:0] ram_idx_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;
  typedef hash_entry_t [HASH_WAYS-1:0] bucket_t;

  // Lookup result of one neighbor
  typedef struct packed {
    logic   hit;
    page_t  base;
    count_t count;
  } voxel_hit_t;

  // Group summary from the page generator
  typedef struct packed {
    logic [GROUP_PAGES_W-1:0] n_pages;
    logic                     capped;
  } group_info_t;

  // Queries waiting for their expansion record
  typedef struct packed {
    query_t query;
    logic   group_first;
    logic   group_last;
  } pending_query_t;

  // Each helper below reads only part of its argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(voxel_key_t key);
    return key.x[BANK_W-1:0] + key.y[BANK_W-1:0] + key.z[BANK_W-1:0];
  endfunction

  // Row of choice table 0 or 1: each bit the parity of the key under its mask
  function automatic row_t row_of(voxel_key_t key, logic choice);
    row_t row;
    for (int i = 0; i < HASH_ROW_W; i++) row[i] = ^(key & ROW_MASKS[choice][i]);
    return row;
  endfunction

  function automatic bucket_idx_t bucket_of(voxel_key_t key, logic choice);
    return {bank_of(key), choice, row_of(key, choice)};
  endfunction

  // Memory of a bucket: bank, table and the low row bits
  function automatic ram_idx_t ram_of(bucket_idx_t bucket);
    return {bucket[BUCKET_W-1:HASH_ROW_W], bucket[HASH_SUB_W-1:0]};
  endfunction

  function automatic ram_addr_t addr_of(bucket_idx_t bucket);
    return bucket[HASH_ROW_W-1:HASH_SUB_W];
  endfunction

  function automatic logic table_of(bucket_idx_t bucket);
    return bucket[HASH_ROW_W];
  endfunction

  function automatic logic table_of_ram(ram_idx_t ram);
    return ram[HASH_SUB_W];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Pages of a voxel, ceil(count / 8)
  function automatic logic [CHAIN_W-1:0] pages_of(count_t count);
    return count[COUNT_W-1:PAGE_POS_W] + CHAIN_W'(|count[PAGE_POS_W-1:0]);
  endfunction

  function automatic logic [WAY_CNT_W-1:0] ways_used(bucket_t bucket);
    logic [WAY_CNT_W-1:0] used;
    used = '0;
    for (int w = 0; w < HASH_WAYS; w++) used += WAY_CNT_W'(bucket[w].valid);
    return used;
  endfunction

  // Neighbor offsets: 0 is the center, then dz outermost and dx innermost
  function automatic logic signed [1:0] offset_delta(int unsigned offset, int unsigned axis);
    int unsigned index;
    if (offset == 0) return 2'sd0;
    index = (offset <= 13) ? offset - 1 : offset;
    case (axis)
      0: return 2'(int'(index % 3) - 1);
      1: return 2'(int'((index / 3) % 3) - 1);
      default: return 2'(int'(index / 9) - 1);
    endcase
  endfunction

  // Bank class of an offset, (dx + dy + dz) mod 4, which is its bank less the center's
  function automatic logic [1:0] offset_class(int unsigned offset);
    return 2'(offset_delta(offset, 0) + offset_delta(offset, 1) + offset_delta(offset, 2));
  endfunction

  // Issue cycle of an offset: its rank among the offsets of its class
  function automatic int unsigned offset_slot(int unsigned offset);
    int unsigned rank;
    rank = 0;
    for (int unsigned o = 0; o < offset; o++) begin
      if (offset_class(o) == offset_class(offset)) rank++;
    end
    return rank;
  endfunction

endpackage
