// Pipelined 32-input bitonic merge with a pair-min stage

module ty_topk_merge
  import ty_pta_pkg::*;
  import ty_topk_pkg::*;
#(
    parameter int unsigned META_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic               i_valid,
    input list_t              i_a,
    input list_t              i_b,
    input logic  [META_W-1:0] i_meta,

    output logic               o_valid,
    output list_t              o_ent,
    output logic  [META_W-1:0] o_meta,

    output logic              o_pre_valid,
    output logic [META_W-1:0] o_pre_meta
);

  localparam int unsigned HALF_LEVELS = $clog2(MERGE_W);
  localparam int unsigned LEVELS = HALF_LEVELS + 1;

  list_t              level_out[LEVELS];
  list_t              stage_r  [LEVELS];
  logic  [META_W-1:0] meta_r   [LEVELS];
  logic  [LEVELS-1:0] valid_r;

  // Pair-min stage keeps the lower half of a against reversed b, which is bitonic
  for (genvar lane = 0; lane < MERGE_W; lane++) begin : g_min
    sort_ent_t unused_hi;

    ty_topk_ce u_ce (
        .i_a (i_a[lane]),
        .i_b (i_b[MERGE_W-1-lane]),
        .o_lo(level_out[0][lane]),
        .o_hi(unused_hi)
    );
  end

  // Half-cleaners at spans 16 down to 1
  for (genvar level = 1; level < LEVELS; level++) begin : g_level
    localparam int unsigned SPAN = MERGE_W >> level;

    for (genvar lane = 0; lane < MERGE_W; lane++) begin : g_lane
      if ((lane & SPAN) == 0) begin : g_ce
        ty_topk_ce u_ce (
            .i_a (stage_r[level-1][lane]),
            .i_b (stage_r[level-1][lane+SPAN]),
            .o_lo(level_out[level][lane]),
            .o_hi(level_out[level][lane+SPAN])
        );
      end
    end
  end

  // Stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LEVELS-2:0], i_valid};
    end
  end

  // Stage data, not reset
  always_ff @(posedge i_clk) begin
    for (int level = 0; level < LEVELS; level++) begin
      stage_r[level] <= level_out[level];
      meta_r[level]  <= (level == 0) ? i_meta : meta_r[level-1];
    end
  end

  assign o_valid = valid_r[LEVELS-1];
  assign o_ent = stage_r[LEVELS-1];
  assign o_meta = meta_r[LEVELS-1];

  // Sideband one stage early, for the decision of the next cycle
  assign o_pre_valid = valid_r[LEVELS-2];
  assign o_pre_meta = meta_r[LEVELS-2];

`ifndef SYNTHESIS
  a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_valid |-> (o_ent[0].key <= o_ent[1].key) && (o_ent[MERGE_W-2].key <= o_ent[MERGE_W-1].key));
`endif

endmodule
