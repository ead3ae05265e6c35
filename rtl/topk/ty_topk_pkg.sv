// Top-k selector types

package ty_topk_pkg;

  import ty_pta_pkg::*;

  localparam int unsigned BLOCK_W = DIST_LANES;
  localparam int unsigned MERGE_W = 2 * DIST_LANES;
  localparam int unsigned LIST_KEEP_SHORT = DIST_LANES;
  localparam int unsigned PHASES = 6;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned QUERY_SLOTS = 16;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned QUERY_CNT_W = 5;
  localparam int unsigned PAIR_SEQ_W = 3;
  localparam int unsigned TOKEN_CNT_W = 2;
  localparam int unsigned BLOCK_CNT_W = 5;
  localparam logic [1:0] K_CODE_32 = 2'd2;

  typedef logic [TAG_W-1:0] tag_t;
  typedef sort_ent_t [BLOCK_W-1:0] block_t;
  typedef sort_ent_t [MERGE_W-1:0] list_t;

  localparam sort_ent_t ENT_NONE = '1;

  typedef logic [PAIR_SEQ_W-1:0] pair_seq_t;

  // Pairs and fold results travel in pair slots, running lists in list slots
  typedef enum logic [1:0] {
    TOK_NONE = 2'd0,
    TOK_PAIR = 2'd1,
    TOK_LIST = 2'd2,
    TOK_FOLD = 2'd3
  } tok_kind_e;

  // Sideband of a token in the merge network
  typedef struct packed {
    tok_kind_e kind;
    tag_t      tag;
    logic      last;
    pair_seq_t seq;
  } tok_meta_t;

  // Sideband of a block in the sorter
  typedef struct packed {
    tag_t tag;
    logic last;
  } blk_meta_t;

  typedef struct packed {
    query_idx_t            qidx;
    logic [CAND_CNT_W-1:0] found;
    logic                  capped;
  } query_info_t;

  // Operations of a list slot
  typedef enum logic [2:0] {
    LOP_NONE       = 3'd0,
    LOP_NEW        = 3'd1,
    LOP_MERGE_PAIR = 3'd2,
    LOP_RECIRC     = 3'd3,
    LOP_BLOCKS     = 3'd4
  } list_op_e;

  // Operations of a pair slot
  typedef enum logic [2:0] {
    POP_NONE   = 3'd0,
    POP_BLOCKS = 3'd1,
    POP_FOLD   = 3'd2,
    POP_RECIRC = 3'd3,
    POP_MEET   = 3'd4
  } pair_op_e;

  // Compare levels of a bitonic sort of WIDTH inputs, in order
  function automatic int unsigned sort_levels(int unsigned width);
    int unsigned levels = 0;
    for (int unsigned size = 2; size <= width; size *= 2) levels += $clog2(size);
    return levels;
  endfunction

  function automatic int unsigned sort_level_size(int unsigned width, int unsigned level);
    int unsigned count = 0;
    for (int unsigned size = 2; size <= width; size *= 2) begin
      for (int unsigned span = size / 2; span >= 1; span /= 2) begin
        if (count == level) return size;
        count++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned sort_level_span(int unsigned width, int unsigned level);
    int unsigned count = 0;
    for (int unsigned size = 2; size <= width; size *= 2) begin
      for (int unsigned span = size / 2; span >= 1; span /= 2) begin
        if (count == level) return span;
        count++;
      end
    end
    return 0;
  endfunction

endpackage
