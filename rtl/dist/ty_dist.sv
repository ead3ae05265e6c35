// Distance lanes

module ty_dist
  import ty_pta_pkg::*;
  import ty_dist_pkg::*;
#(
    parameter bit RADIUS_EN = 1'b1
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_flush,
    // The lanes read only the radius fields of the job configuration
    // verilator lint_off UNUSEDSIGNAL
    input job_cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL

    input  logic      i_cand_valid,
    output logic      o_cand_ready,
    input  cand_blk_t i_cand,

    output logic      o_dist_valid,
    input  logic      i_dist_ready,
    output dist_blk_t o_dist,
    output logic      o_query_done
);

  localparam int unsigned CAND_BLK_W = $bits(cand_blk_t);
  localparam int unsigned DIST_BLK_W = $bits(dist_blk_t);

  logic                          in_valid;
  cand_blk_t                     in_blk;
  logic                          advance;
  logic                          out_ready;
  logic                          key_valid;
  dist_blk_t                     key_blk;
  logic                          query_done_r;
  logic                          radius_on_r;
  logic         [          31:0] radius_sq_r;

  logic                          diff_valid_r;
  blk_head_t                     diff_head_r;
  lane_diff_t   [DIST_LANES-1:0] diff_r;
  lane_diff_t   [DIST_LANES-1:0] diff_nxt;

  logic                          square_valid_r;
  blk_head_t                     square_head_r;
  lane_square_t [DIST_LANES-1:0] square_r;
  lane_square_t [DIST_LANES-1:0] square_nxt;

  logic                          sum_valid_r;
  blk_head_t                     sum_head_r;
  lane_sum_t    [DIST_LANES-1:0] sum_r;
  lane_sum_t    [DIST_LANES-1:0] sum_nxt;

  // Input slice
  ty_skid #(
      .DATA_W(CAND_BLK_W)
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_cand_valid && o_cand_ready),
      .o_ready(o_cand_ready),
      .i_data (i_cand),
      .o_valid(in_valid),
      .i_ready(advance),
      .o_data (in_blk)
  );

  // Every stage moves together, and the output slice absorbs the stall edge
  assign advance = out_ready;

  // Differences as magnitudes, because only squares follow
  always_comb begin
    for (int lane = 0; lane < DIST_LANES; lane++) begin
      cand_t cand;
      logic signed [COORD_W:0] delta[AXES];
      cand = in_blk.cand[lane];
      delta[0] = {cand.x[COORD_W-1], cand.x} - {in_blk.query.x[COORD_W-1], in_blk.query.x};
      delta[1] = {cand.y[COORD_W-1], cand.y} - {in_blk.query.y[COORD_W-1], in_blk.query.y};
      delta[2] = {cand.z[COORD_W-1], cand.z} - {in_blk.query.z[COORD_W-1], in_blk.query.z};
      diff_nxt[lane].tag.valid = cand.valid;
      diff_nxt[lane].tag.idx = cand.idx;
      diff_nxt[lane].tag.slot = cand.slot;
      diff_nxt[lane].tag.pos = cand.pos;
      diff_nxt[lane].tag.off = cand.off;
      for (int axis = 0; axis < AXES; axis++) begin
        diff_nxt[lane].mag[axis] = MAG_W'(delta[axis][COORD_W] ? -delta[axis] : delta[axis]);
      end
    end
  end

  // Squares
  always_comb begin
    for (int lane = 0; lane < DIST_LANES; lane++) begin
      square_nxt[lane].tag = diff_r[lane].tag;
      for (int axis = 0; axis < AXES; axis++) begin
        square_nxt[lane].square[axis] = SQUARE_W'(diff_r[lane].mag[axis]) * SQUARE_W'(diff_r[lane].mag[axis]);
      end
    end
  end

  // Sum of squares
  always_comb begin
    for (int lane = 0; lane < DIST_LANES; lane++) begin
      sum_nxt[lane].tag = square_r[lane].tag;
      sum_nxt[lane].distance = DIST_W'(square_r[lane].square[0]) + DIST_W'(square_r[lane].square[1])
          + DIST_W'(square_r[lane].square[2]);
    end
  end

  // Copy the radius fields, which reach every lane's key. The configuration is held through the
  // job, and the first block reaches the mask several cycles after the start.
  always_ff @(posedge i_clk) begin
    radius_on_r <= i_cfg.radius_on;
    radius_sq_r <= i_cfg.radius_sq;
  end

  // Radius mask and sort keys
  always_comb begin
    key_valid      = sum_valid_r;
    key_blk.qidx   = sum_head_r.qidx;
    key_blk.first  = sum_head_r.first;
    key_blk.last   = sum_head_r.last;
    key_blk.capped = sum_head_r.capped;
    for (int lane = 0; lane < DIST_LANES; lane++) begin
      logic keep;
      keep = sum_r[lane].tag.valid;
      if (RADIUS_EN && radius_on_r && (sum_r[lane].distance > DIST_W'(radius_sq_r))) begin
        keep = 1'b0;
      end
      key_blk.ent[lane].key  = keep ? {sum_r[lane].distance, sum_r[lane].tag.idx} : KEY_INVALID;
      key_blk.ent[lane].slot = sum_r[lane].tag.slot;
      key_blk.ent[lane].pos  = sum_r[lane].tag.pos;
      key_blk.ent[lane].off  = sum_r[lane].tag.off;
    end
  end

  // Stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      diff_valid_r   <= 1'b0;
      square_valid_r <= 1'b0;
      sum_valid_r    <= 1'b0;
    end else if (advance) begin
      diff_valid_r   <= in_valid;
      square_valid_r <= diff_valid_r;
      sum_valid_r    <= square_valid_r;
    end
  end

  // Stage data, not reset. Only the first stage waits for a valid. The later
  // stages compute from held values, so they hold as well, and the stall
  // enable does not gain a gate on its large fan-out.
  always_ff @(posedge i_clk) begin
    if (advance && in_valid) begin
      diff_head_r.qidx   <= in_blk.query.qidx;
      diff_head_r.first  <= in_blk.first;
      diff_head_r.last   <= in_blk.last;
      diff_head_r.capped <= in_blk.capped;
      diff_r             <= diff_nxt;
    end
    if (advance) begin
      square_head_r <= diff_head_r;
      square_r      <= square_nxt;
      sum_head_r    <= square_head_r;
      sum_r         <= sum_nxt;
    end
  end

  // Output slice
  ty_skid #(
      .DATA_W(DIST_BLK_W)
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(key_valid),
      .o_ready(out_ready),
      .i_data (key_blk),
      .o_valid(o_dist_valid),
      .i_ready(i_dist_ready),
      .o_data (o_dist)
  );

  // End of query
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      query_done_r <= 1'b0;
    end else begin
      query_done_r <= o_dist_valid && i_dist_ready && o_dist.last;
    end
  end

  assign o_query_done = query_done_r;

`ifndef SYNTHESIS
  a_cand_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_cand_valid && !o_cand_ready |=> i_cand_valid && $stable(
      i_cand
  ));
  a_dist_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_dist_valid && !i_dist_ready |=> o_dist_valid && $stable(
      o_dist
  ));
  a_valid_lanes_keyed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    key_valid |-> (key_blk.ent[0].key == KEY_INVALID) || key_blk.ent[0].key[POINT_IDX_W-1:0] == sum_r[0].tag.idx);
  a_valid_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_dist_valid);
  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_query_done |-> $past(
      o_dist_valid && i_dist_ready && o_dist.last
  ));
`endif

endmodule
