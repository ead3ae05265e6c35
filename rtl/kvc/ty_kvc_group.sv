// Group table, query order and pin release

module ty_kvc_group
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic [EDGE_W-1:0] i_edge_exp,

    input  logic       i_exp_valid,
    output logic       o_exp_ready,
    input  exp_query_t i_exp,

    input  logic       i_page_valid,
    output logic       o_page_ready,
    input  page_pair_t i_page,

    output logic    o_look_valid,
    input  logic    i_look_ready,
    output lookup_t o_look,

    input logic     i_wr_valid,
    input list_wr_t i_wr,

    output logic  o_walk_valid,
    output walk_t o_walk,
    input  logic  i_walk_pop,

    input logic i_done,

    output logic [1:0]             o_rel_valid,
    output logic [1:0][SLOT_W-1:0] o_rel_slot
);

  localparam int unsigned MAX_GROUP_ROWS = (MAX_GROUP_PAGES + 1) / 2;
  localparam int unsigned GROUP_CNT_W = GROUP_W + 1;
  localparam int unsigned QUERY_CNT_W = QUERY_W + 1;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [QUERY_W-1:0] qptr_t;
  typedef logic [LIST_ROW_W-1:0] list_row_idx_t;

  typedef struct packed {
    group_t                  group;
    voxel_key_t              voxel;
    list_row_idx_t           start;
    logic [GROUP_ROWS_W-1:0] rows;
  } pending_t;

  function automatic logic [GROUP_ROWS_W-1:0] rows_of(logic [GROUP_PAGES_W-1:0] n_pages);
    return GROUP_ROWS_W'((GROUP_ROWS_W + 1)'(n_pages) + 1'b1 >> 1);
  endfunction

  // Group table
  list_row_idx_t                     start_r       [ GROUPS];
  logic          [GROUP_PAGES_W-1:0] n_pages_r     [ GROUPS];
  logic          [       GROUPS-1:0] looked_r;
  logic          [       GROUPS-1:0] release_r;
  group_t                            group_wr_r;
  group_t                            group_rel_r;
  logic          [  GROUP_CNT_W-1:0] group_count_r;
  group_t                            group_cur_r;
  list_row_idx_t                     row_wr_r;
  logic          [  LIST_USED_W-1:0] rows_used_r;
  logic          [  LIST_USED_W-1:0] freed_rows_r;

  // Queries in flight
  query_ent_t                        query_r       [QUERIES];
  qptr_t                             query_wr_r;
  qptr_t                             query_walk_r;
  qptr_t                             query_ret_r;
  logic          [  QUERY_CNT_W-1:0] query_count_r;
  logic          [  QUERY_CNT_W-1:0] walk_count_r;

  logic                              accept;
  logic                              new_group;
  logic          [ GROUP_ROWS_W-1:0] new_rows;
  group_t                            query_group;
  logic                              group_free;
  logic                              retire_group;

  logic                              pend_room;
  logic                              pend_valid;
  logic                              pend_pop;
  pending_t                          pend_head;
  pending_t                          pend_new;
  logic          [ GROUP_ROWS_W-1:0] page_beat_r;

  // Accept a query when the largest group would still fit
  assign o_exp_ready = query_count_r < QUERY_CNT_W'(QUERIES)
                    && group_count_r < GROUP_CNT_W'(GROUPS)
                    && rows_used_r <= LIST_USED_W'(LIST_ROWS - MAX_GROUP_ROWS)
                    && pend_room;
  assign accept = i_exp_valid && o_exp_ready;
  assign new_group = accept && i_exp.group_first;
  assign new_rows = rows_of(i_exp.n_pages);
  assign query_group = i_exp.group_first ? group_wr_r : group_cur_r;

  // Groups waiting for their page entries

  assign pend_new.group = group_wr_r;
  assign pend_new.voxel.x = i_exp.query.x >>> i_edge_exp;
  assign pend_new.voxel.y = i_exp.query.y >>> i_edge_exp;
  assign pend_new.voxel.z = i_exp.query.z >>> i_edge_exp;
  assign pend_new.start = row_wr_r;
  assign pend_new.rows = new_rows;

  ty_fifo #(
      .DATA_W($bits(pending_t)),
      .DEPTH (PENDING_GROUPS)
  ) u_pending (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_clear),
      .i_valid(new_group && i_exp.n_pages != '0),
      .o_ready(pend_room),
      .i_data(pend_new),
      .o_valid(pend_valid),
      .i_ready(pend_pop),
      .o_data(pend_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()  // occupancy is not needed
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Tag each page pair with its group and list row
  assign o_look_valid = i_page_valid && pend_valid;
  assign o_page_ready = i_look_ready && pend_valid;
  assign o_look.pair  = i_page;
  assign o_look.row   = pend_head.start + list_row_idx_t'(page_beat_r);
  assign o_look.group = pend_head.group;
  assign o_look.voxel = pend_head.voxel;
  assign pend_pop     = o_look_valid && i_look_ready && page_beat_r == pend_head.rows - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      page_beat_r <= '0;
    end else if (o_look_valid && i_look_ready) begin
      page_beat_r <= pend_pop ? '0 : page_beat_r + 1'b1;
    end
  end

  // Mark a group looked up once its last row is in the lists
  logic   wr_last_r;
  group_t wr_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_last_r <= 1'b0;
    end else begin
      wr_last_r <= i_wr_valid && i_wr.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) wr_group_r <= i_wr.group;
  end

  // Release walker over the release copy of the lists
  logic                         list_rd_en;
  logic                         list_busy;
  list_row_t                    list_rd_data;
  logic      [GROUP_ROWS_W-1:0] rel_row_r;
  logic      [GROUP_ROWS_W-1:0] rel_rows;
  logic                         rel_active;
  logic                         rel_issued_all;
  logic                         rd_valid_r;
  logic                         rd_two_r;

  assign rel_rows       = rows_of(n_pages_r[group_rel_r]);
  assign rel_active     = group_count_r != '0 && release_r[group_rel_r];
  assign rel_issued_all = rel_row_r == rel_rows;
  assign list_rd_en     = rel_active && !rel_issued_all && !list_busy;
  assign group_free     = rel_active && rel_issued_all && !rd_valid_r;

  ty_kvc_list u_release_list (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_wr_valid(i_wr_valid),
      .i_wr      (i_wr),
      .i_rd_en   (list_rd_en),
      .i_rd_row  (start_r[group_rel_r] + list_row_idx_t'(rel_row_r)),
      .o_rd_busy (list_busy),
      .o_rd_data (list_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rel_row_r  <= '0;
      rd_valid_r <= 1'b0;
      rd_two_r   <= 1'b0;
    end else begin
      rd_valid_r <= list_rd_en;
      rd_two_r   <= {rel_row_r, 1'b1} < (GROUP_ROWS_W + 1)'(n_pages_r[group_rel_r]);
      if (list_rd_en) rel_row_r <= rel_row_r + 1'b1;
      else if (group_free) rel_row_r <= '0;
    end
  end

  // Register the releases, because the slot state behind them is deep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_rel_valid <= '0;
    end else begin
      o_rel_valid[0] <= rd_valid_r;
      o_rel_valid[1] <= rd_valid_r && rd_two_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_rel_slot[0] <= list_rd_data[0].slot;
    o_rel_slot[1] <= list_rd_data[1].slot;
  end

  // Group and query bookkeeping
  assign retire_group = i_done && query_r[query_ret_r].group_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      looked_r      <= '0;
      release_r     <= '0;
      group_wr_r    <= '0;
      group_rel_r   <= '0;
      group_count_r <= '0;
      group_cur_r   <= '0;
      row_wr_r      <= '0;
      rows_used_r   <= '0;
      freed_rows_r  <= '0;
      query_wr_r    <= '0;
      query_walk_r  <= '0;
      query_ret_r   <= '0;
      query_count_r <= '0;
      walk_count_r  <= '0;
    end else begin
      if (wr_last_r) looked_r[wr_group_r] <= 1'b1;
      if (retire_group) release_r[query_r[query_ret_r].group] <= 1'b1;
      if (new_group) begin
        group_wr_r            <= group_wr_r + 1'b1;
        group_cur_r           <= group_wr_r;
        row_wr_r              <= row_wr_r + list_row_idx_t'(new_rows);
        looked_r[group_wr_r]  <= i_exp.n_pages == '0;
        release_r[group_wr_r] <= 1'b0;
      end
      if (group_free) begin
        group_rel_r            <= group_rel_r + 1'b1;
        looked_r[group_rel_r]  <= 1'b0;
        release_r[group_rel_r] <= 1'b0;
      end
      group_count_r <= group_count_r + GROUP_CNT_W'(new_group) - GROUP_CNT_W'(group_free);
      // Return a freed group's rows one cycle late, which only delays a new group by a cycle,
      // to keep the page-count lookup out of the three-way sum
      freed_rows_r  <= group_free ? LIST_USED_W'(rel_rows) : '0;
      rows_used_r   <= rows_used_r + (new_group ? LIST_USED_W'(new_rows) : '0) - freed_rows_r;
      if (accept) query_wr_r <= query_wr_r + 1'b1;
      if (i_walk_pop) query_walk_r <= query_walk_r + 1'b1;
      if (i_done) query_ret_r <= query_ret_r + 1'b1;
      query_count_r <= query_count_r + QUERY_CNT_W'(accept) - QUERY_CNT_W'(i_done);
      walk_count_r  <= walk_count_r + QUERY_CNT_W'(accept) - QUERY_CNT_W'(i_walk_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_group) begin
      start_r[group_wr_r]   <= row_wr_r;
      n_pages_r[group_wr_r] <= i_exp.n_pages;
    end
    if (accept) begin
      query_r[query_wr_r].query      <= i_exp.query;
      query_r[query_wr_r].capped     <= i_exp.capped;
      query_r[query_wr_r].group_last <= i_exp.group_last;
      query_r[query_wr_r].group      <= query_group;
    end
  end

  // Next query for the candidate walker
  query_t walk_query;
  logic   walk_capped;
  group_t walk_group;

  assign walk_query = query_r[query_walk_r].query;
  assign walk_capped = query_r[query_walk_r].capped;
  assign walk_group = query_r[query_walk_r].group;
  assign o_walk_valid = walk_count_r != '0 && looked_r[walk_group];
  assign o_walk.query = walk_query;
  assign o_walk.capped = walk_capped;
  assign o_walk.start = start_r[walk_group];
  assign o_walk.n_pages = n_pages_r[walk_group];

`ifndef SYNTHESIS
  logic have_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) have_group_r <= 1'b0;
    else if (new_group) have_group_r <= 1'b1;
  end

  a_first_query_opens_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    accept && !have_group_r |-> i_exp.group_first);
  a_group_pages_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    new_group |-> i_exp.n_pages <= GROUP_PAGES_W'(MAX_GROUP_PAGES));
  a_page_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_look_valid && i_look_ready |-> i_page.last == pend_pop);
  a_walk_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_walk_pop |-> o_walk_valid);
  a_done_walked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_done |-> query_count_r > walk_count_r);
  a_release_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    retire_group |-> query_r[query_ret_r].group == group_rel_r + GROUP_W'($countones(
      release_r
  )));
  a_rows_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rows_used_r <= LIST_USED_W'(LIST_ROWS));
`endif

endmodule
