// Pipelined bitonic block sorter

module ty_topk_sort16
  import ty_pta_pkg::*;
  import ty_topk_pkg::*;
#(
    parameter int unsigned META_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_advance,

    input logic                i_valid,
    input block_t              i_ent,
    input logic   [META_W-1:0] i_meta,

    output logic                o_valid,
    output block_t              o_ent,
    output logic   [META_W-1:0] o_meta
);

  localparam int unsigned LEVELS = sort_levels(BLOCK_W);

  block_t              level_in [LEVELS];
  block_t              level_out[LEVELS];
  block_t              stage_r  [LEVELS];
  logic   [META_W-1:0] meta_r   [LEVELS];
  logic   [LEVELS-1:0] valid_r;

  // One compare level a stage
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned SIZE = sort_level_size(BLOCK_W, level);
    localparam int unsigned SPAN = sort_level_span(BLOCK_W, level);

    if (level == 0) begin : g_first
      assign level_in[level] = i_ent;
    end else begin : g_next
      assign level_in[level] = stage_r[level-1];
    end

    for (genvar lane = 0; lane < BLOCK_W; lane++) begin : g_lane
      if ((lane & SPAN) == 0) begin : g_ce
        sort_ent_t lo;
        sort_ent_t hi;

        ty_topk_ce u_ce (
            .i_a (level_in[level][lane]),
            .i_b (level_in[level][lane+SPAN]),
            .o_lo(lo),
            .o_hi(hi)
        );

        // Ascending runs where the size bit is clear, descending elsewhere
        if ((lane & SIZE) == 0) begin : g_up
          assign level_out[level][lane]      = lo;
          assign level_out[level][lane+SPAN] = hi;
        end else begin : g_down
          assign level_out[level][lane]      = hi;
          assign level_out[level][lane+SPAN] = lo;
        end
      end
    end
  end

  // Stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else if (i_advance) begin
      valid_r <= {valid_r[LEVELS-2:0], i_valid};
    end
  end

  // Stage data, not reset
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int level = 0; level < LEVELS; level++) begin
        stage_r[level] <= level_out[level];
        meta_r[level]  <= (level == 0) ? i_meta : meta_r[level-1];
      end
    end
  end

  assign o_valid = valid_r[LEVELS-1];
  assign o_ent   = stage_r[LEVELS-1];
  assign o_meta  = meta_r[LEVELS-1];

`ifndef SYNTHESIS
  a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_valid |-> (o_ent[0].key <= o_ent[1].key) && (o_ent[BLOCK_W-2].key <= o_ent[BLOCK_W-1].key));
`endif

endmodule
