// Tychy-FPS argmax tree

module ty_fps_lanes_argmax
  import ty_fps_pkg::*;
#(
    localparam int unsigned LANE_W  = $clog2(LANES),
    localparam int unsigned GROUP_W = SLOT_W - LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic                             i_valid,
    input logic                             i_last,
    input logic   [GROUP_W-1:0]             i_group,
    input logic   [  LANES-1:0]             i_candidate,
    input logic   [  LANES-1:0][DIST_W-1:0] i_distance,
    input point_t [  LANES-1:0]             i_point,

    output logic                o_valid,
    output logic                o_last,
    output logic                o_found,
    output logic   [SLOT_W-1:0] o_index,
    output logic   [DIST_W-1:0] o_distance,
    output point_t              o_point
);

  localparam int unsigned LEVELS = LANE_W;
  localparam int unsigned NODES = LANES - 1;

  typedef struct packed {
    logic              found;
    logic [DIST_W-1:0] distance;
    logic [LANE_W-1:0] lane;
    point_t            point;
  } node_t;

  // Nodes of level l (1 to LEVELS) start at LANES - (LANES >> (l - 1))
  function automatic int unsigned level_base(int unsigned level);
    return LANES - (LANES >> (level - 1));
  endfunction

  // The lower lane wins a tie, because it holds the lower index
  function automatic node_t pick(node_t low, node_t high);
    if (high.found && (!low.found || high.distance > low.distance)) return high;
    return low;
  endfunction

  node_t [ LANES-1:0]              leaf;
  node_t [ NODES-1:0]              node_r;
  logic  [LEVELS-1:0]              valid_r;
  logic  [LEVELS-1:0]              last_r;
  logic  [LEVELS-1:0][GROUP_W-1:0] group_r;

  // Leaves
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      leaf[l].found    = i_valid && i_candidate[l];
      leaf[l].distance = i_distance[l];
      leaf[l].lane     = LANE_W'(l);
      leaf[l].point    = i_point[l];
    end
  end

  // One level of the tree a stage
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LANES / 2; n++) begin
      node_r[n] <= pick(leaf[2*n], leaf[2*n+1]);
    end
    for (int level = 2; level <= LEVELS; level++) begin
      for (int n = 0; n < (LANES >> level); n++) begin
        node_r[level_base(level)+n] <=
            pick(node_r[level_base(level-1)+2*n], node_r[level_base(level-1)+2*n+1]);
      end
    end
  end

  // Group, last flag and valid beside the tree
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
      last_r  <= '0;
    end else begin
      valid_r <= {valid_r[LEVELS-2:0], i_valid};
      last_r  <= {last_r[LEVELS-2:0], i_valid && i_last};
    end
  end

  always_ff @(posedge i_clk) begin
    group_r <= {group_r[LEVELS-2:0], i_group};
  end

  assign o_valid    = valid_r[LEVELS-1];
  assign o_last     = last_r[LEVELS-1];
  assign o_found    = node_r[NODES-1].found;
  assign o_index    = {group_r[LEVELS-1], node_r[NODES-1].lane};
  assign o_distance = node_r[NODES-1].distance;
  assign o_point    = node_r[NODES-1].point;

`ifndef SYNTHESIS
  a_last_is_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_last |-> o_valid);
`endif

endmodule
