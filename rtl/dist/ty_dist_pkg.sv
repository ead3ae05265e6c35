// Distance lane types

package ty_dist_pkg;

  import ty_pta_pkg::*;

  localparam int unsigned AXES = 3;
  localparam int unsigned MAG_W = COORD_W;
  localparam int unsigned SQUARE_W = 2 * MAG_W;

  // Candidate fields that ride along with the arithmetic
  typedef struct packed {
    logic                  valid;
    point_idx_t            idx;
    logic [SLOT_W-1:0]     slot;
    logic [PAGE_POS_W-1:0] pos;
    logic [OFFSET_W-1:0]   off;
  } lane_tag_t;

  typedef struct packed {
    lane_tag_t                  tag;
    logic [AXES-1:0][MAG_W-1:0] mag;
  } lane_diff_t;

  typedef struct packed {
    lane_tag_t                     tag;
    logic [AXES-1:0][SQUARE_W-1:0] square;
  } lane_square_t;

  typedef struct packed {
    lane_tag_t         tag;
    logic [DIST_W-1:0] distance;
  } lane_sum_t;

  typedef struct packed {
    query_idx_t qidx;
    logic       first;
    logic       last;
    logic       capped;
  } blk_head_t;

endpackage
