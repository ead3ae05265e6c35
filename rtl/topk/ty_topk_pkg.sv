// Top-k selector types

package ty_topk_pkg;

  import ty_pta_pkg::*;

  localparam int unsigned BLOCK_W = DIST_LANES;
  localparam int unsigned MERGE_W = 2 * DIST_LANES;
  localparam int unsigned QUERY_SLOTS = 16;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned QUERY_CNT_W = 5;
  localparam int unsigned BLOCK_CNT_W = 5;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_CNT_W = 3;
  localparam int unsigned LIST_REGS = 5;
  localparam int unsigned TOKEN_LIMIT = 9;
  localparam int unsigned TOKEN_CNT_W = 4;
  localparam int unsigned MAX_BLOCKS = (MAX_GROUP_PAGES + 1) / 2;
  localparam int unsigned TOKEN_WEIGHT_W = $clog2(MAX_BLOCKS + 1);

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [TOKEN_WEIGHT_W-1:0] weight_t;
  typedef sort_ent_t [BLOCK_W-1:0] block_t;
  typedef sort_ent_t [MERGE_W-1:0] list_t;

  localparam sort_ent_t ENT_NONE = '1;

  // Sideband of a token in the merge network
  typedef struct packed {
    tag_t    tag;
    weight_t weight;
  } tok_meta_t;

  // Sideband of a block in the sorter and the block queue
  typedef struct packed {
    tag_t tag;
    logic last;
  } blk_meta_t;

  typedef struct packed {
    query_idx_t            qidx;
    logic [CAND_CNT_W-1:0] found;
    logic                  capped;
    weight_t               blocks;
  } query_info_t;

  // Operation issued into the merge network
  typedef enum logic [1:0] {
    OP_NONE   = 2'd0,
    OP_PAIR   = 2'd1,
    OP_MERGE  = 2'd2,
    OP_RECIRC = 2'd3
  } op_kind_e;

  // Choice for the next cycle, held in a register with its operand selects decoded
  typedef struct packed {
    op_kind_e             kind;
    logic                 a_out;
    logic                 a_queue;
    logic                 a_none;
    logic                 b_queue;
    logic                 single;
    logic [LIST_REGS-1:0] partner;
    logic                 park;
    logic [LIST_REGS-1:0] park_sel;
  } decision_t;

  localparam decision_t DECISION_IDLE = '{kind: OP_NONE, a_none: 1'b1, default: '0};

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
