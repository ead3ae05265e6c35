// Candidate walker over the coordinate store

module ty_kvc_cand
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input  logic  i_walk_valid,
    input  walk_t i_walk,
    output logic  o_walk_pop,

    input logic     i_wr_valid,
    input list_wr_t i_wr,

    input  logic [KVC_SLOTS-1:0]             i_coord_ready,
    input  logic                             i_coord_busy,
    output logic [          1:0]             o_coord_en,
    output logic [          1:0][SLOT_W-1:0] o_coord_row,
    input  row_t [          1:0]             i_coord_data,

    output logic      o_cand_valid,
    input  logic      i_cand_ready,
    output cand_blk_t o_cand
);

  localparam int unsigned POS_BITS = 4 * COORD_W;

  typedef logic [LIST_ROW_W-1:0] list_row_idx_t;

  typedef struct packed {
    query_t query;
    logic   capped;
    logic   first;
    logic   last;
    logic   two;
    logic   empty;
  } beat_meta_t;

  // Next walk, taken from the group a query ahead
  logic                           next_valid_r;
  walk_t                          next_r;
  logic                           advance;

  // Walk state
  logic                           cur_valid_r;
  walk_t                          cur_r;
  logic       [GROUP_PAGES_W-1:0] cur_row_r;
  logic       [GROUP_PAGES_W-1:0] cur_rows;
  logic                           cur_empty;
  logic                           cur_last;
  logic                           issue;
  beat_meta_t                     issue_meta;

  // Row read from the walk copy
  logic                           w1_valid_r;
  beat_meta_t                     w1_meta_r;
  list_row_t                      w1_row;
  logic                           w1_ready;
  logic                           w1_fire;
  logic                           list_busy;

  // Coordinates read from the store
  logic                           w2_valid_r;
  beat_meta_t                     w2_meta_r;
  list_row_t                      w2_row_r;
  logic                           w2_ready;

  cand_blk_t                      cand;
  logic                           out_ready;

  assign cur_rows  = GROUP_PAGES_W'(({1'b0, cur_r.n_pages} + 1'b1) >> 1);
  assign cur_empty = cur_r.n_pages == '0;
  assign cur_last  = cur_empty || cur_row_r == cur_rows - 1'b1;
  assign w1_ready  = !w1_valid_r || w1_fire;
  assign issue     = cur_valid_r && w1_ready && (cur_empty || !list_busy);
  assign advance   = next_valid_r && (!cur_valid_r || (issue && cur_last));

  always_comb begin
    issue_meta.query  = cur_r.query;
    issue_meta.capped = cur_r.capped;
    issue_meta.first  = cur_row_r == '0;
    issue_meta.last   = cur_last;
    issue_meta.two    = {cur_row_r, 1'b1} < {1'b0, cur_r.n_pages};
    issue_meta.empty  = cur_empty;
  end

  // Take the next walk only into an empty register. The group's counters then never wait on the
  // coordinate check, and a query of one row costs one idle cycle.
  assign o_walk_pop = i_walk_valid && !next_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      next_valid_r <= 1'b0;
    end else if (o_walk_pop) begin
      next_valid_r <= 1'b1;
    end else if (advance) begin
      next_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_walk_pop) next_r <= i_walk;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cur_valid_r <= 1'b0;
      cur_row_r   <= '0;
    end else if (advance) begin
      cur_valid_r <= 1'b1;
      cur_row_r   <= '0;
    end else if (issue) begin
      cur_valid_r <= !cur_last;
      cur_row_r   <= cur_row_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) cur_r <= next_r;
  end

  // Walk copy of the page lists
  ty_kvc_list u_walk_list (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_wr_valid(i_wr_valid),
      .i_wr      (i_wr),
      .i_rd_en   (issue && !cur_empty),
      .i_rd_row  (cur_r.start + list_row_idx_t'(cur_row_r)),
      .o_rd_busy (list_busy),
      .o_rd_data (w1_row)
  );

  // Read both pages' coordinates once they have arrived
  assign w1_fire = w1_valid_r && w2_ready
                && (w1_meta_r.empty
                    || (!i_coord_busy && i_coord_ready[w1_row[0].slot]
                        && (!w1_meta_r.two || i_coord_ready[w1_row[1].slot])));

  assign o_coord_en[0] = w1_fire && !w1_meta_r.empty;
  assign o_coord_en[1] = w1_fire && !w1_meta_r.empty && w1_meta_r.two;
  assign o_coord_row[0] = w1_row[0].slot;
  assign o_coord_row[1] = w1_row[1].slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
    end else begin
      if (w1_ready) w1_valid_r <= issue;
      if (w2_ready) w2_valid_r <= w1_fire;
    end
  end

  // Load each stage's data whenever the stage can take a beat, which keeps the late fire
  // signals off the wide registers. A stage that takes no beat is marked empty.
  always_ff @(posedge i_clk) begin
    if (w1_ready) w1_meta_r <= issue_meta;
    if (w2_ready) begin
      w2_meta_r <= w1_meta_r;
      w2_row_r  <= w1_row;
    end
  end

  // Form the block from the coordinates read in the cycle before
  always_comb begin
    cand.query  = w2_meta_r.query;
    cand.first  = w2_meta_r.first;
    cand.last   = w2_meta_r.last;
    cand.capped = w2_meta_r.capped;
    for (int l = 0; l < DIST_LANES; l++) begin
      automatic int unsigned e = l / PAGE_POINTS;
      automatic int unsigned p = l % PAGE_POINTS;
      automatic logic [POS_BITS-1:0] rec = i_coord_data[e][p*POS_BITS+:POS_BITS];
      cand.cand[l].valid = !w2_meta_r.empty && (e == 0 || w2_meta_r.two)
                        && PAGE_CNT_W'(p) < w2_row_r[e].use_count;
      cand.cand[l].x = rec[0*COORD_W+:COORD_W];
      cand.cand[l].y = rec[1*COORD_W+:COORD_W];
      cand.cand[l].z = rec[2*COORD_W+:COORD_W];
      cand.cand[l].idx = rec[3*COORD_W+:COORD_W];
      cand.cand[l].slot = w2_row_r[e].slot;
      cand.cand[l].pos = PAGE_POS_W'(p);
      cand.cand[l].off = w2_row_r[e].off;
    end
  end

  // Register the output in a skid slice. Its ready is a register, so the port's ready reaches
  // only the slice and not the walk, whose enables fan out over wide registers.
  assign w2_ready = !w2_valid_r || out_ready;

  ty_skid #(
      .DATA_W($bits(cand_blk_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_clear),
      .i_valid(w2_valid_r),
      .o_ready(out_ready),
      .i_data (cand),
      .o_valid(o_cand_valid),
      .i_ready(i_cand_ready),
      .o_data (o_cand)
  );

`ifndef SYNTHESIS
  a_cand_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_cand_valid && !i_cand_ready |=> o_cand_valid && $stable(
      o_cand
  ));
  a_walk_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !(o_walk_pop && advance));
  a_coord_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_coord_en[0] |-> i_coord_ready[o_coord_row[0]]);
`endif

endmodule
