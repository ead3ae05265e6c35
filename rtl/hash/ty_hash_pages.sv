// Page list of a voxel group, two entries a cycle

module ty_hash_pages
  import ty_pta_pkg::*;
  import ty_hash_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Lookup results
    input  logic                     i_res_valid,
    input  voxel_hit_t [OFFSETS-1:0] i_res,
    output logic                     o_res_done,

    // Page beats and group summaries
    output logic        o_beat_valid,
    input  logic        i_beat_ready,
    output page_pair_t  o_beat,
    output logic        o_info_valid,
    input  logic        i_info_ready,
    output group_info_t o_info
);

  localparam int unsigned BUDGET_W = CAND_CNT_W;
  localparam int unsigned PICKS = 2;
  localparam logic [BUDGET_W-1:0] BUDGET_FULL = BUDGET_W'(MAX_CAND);

  typedef logic [OFFSET_W-1:0] off_t;
  typedef logic [BUDGET_W-1:0] budget_t;
  typedef logic [PAGE_CNT_W-1:0] pcnt_t;

  // A voxel with pages still to issue: its next page, the points from there on, and the
  // sizes of that page and the one after, kept ready so no compare sits in the budget chain
  typedef struct packed {
    off_t   off;
    page_t  page;
    count_t rem;
    logic   more;
    logic   more2;
    pcnt_t  points;
    pcnt_t  points2;
  } run_t;

  function automatic pcnt_t clip_points(count_t rem);
    return (rem > count_t'(PAGE_POINTS)) ? pcnt_t'(PAGE_POINTS) : pcnt_t'(rem);
  endfunction

  function automatic run_t run_of(off_t off, page_t page, count_t rem);
    run_t run;
    run.off     = off;
    run.page    = page;
    run.rem     = rem;
    run.more    = rem > count_t'(PAGE_POINTS);
    run.more2   = rem > count_t'(2 * PAGE_POINTS);
    run.points  = clip_points(rem);
    run.points2 = clip_points(rem - count_t'(PAGE_POINTS));
    return run;
  endfunction

  // A page takes what is left of the 256 candidates
  function automatic pcnt_t page_use(pcnt_t points, budget_t budget);
    return (budget_t'(points) > budget) ? pcnt_t'(budget) : points;
  endfunction

  // Group state: the voxel issuing now (A), the next hit voxel, and the hits behind it
  logic                        active_r;
  logic                        a_valid_r;
  run_t                        a_r;
  logic                        head_valid_r;
  run_t                        head_r;
  logic    [      OFFSETS-1:0] rest_r;
  budget_t                     budget_r;
  logic    [GROUP_PAGES_W-1:0] npages_r;
  logic                        beat_ready;
  logic                        info_ready;
  logic                        load;
  logic                        step;

  assign load = !active_r && i_res_valid;
  assign step = active_r && beat_ready && info_ready;

  // First two hits of the new group at a load, else of the hits not yet queued
  function automatic logic [OFFSETS-1:0] first_set(logic [OFFSETS-1:0] mask);
    logic [OFFSETS-1:0] below;
    below = mask << 1;
    for (int d = 1; d < OFFSETS; d = d * 2) below = below | (below << d);
    return mask & ~below;
  endfunction

  logic [OFFSETS-1:0]              pick_mask;
  logic [  PICKS-1:0][OFFSETS-1:0] pick_oh;
  logic [  PICKS-1:0]              pick_valid;
  logic [OFFSETS-1:0]              pick_left;
  run_t [  PICKS-1:0]              pick;

  always_comb begin
    for (int o = 0; o < OFFSETS; o++) pick_mask[o] = load ? i_res[o].hit : rest_r[o];
    pick_oh[0]    = first_set(pick_mask);
    pick_oh[1]    = first_set(pick_mask & ~pick_oh[0]);
    pick_valid[0] = |pick_mask;
    pick_valid[1] = |(pick_mask & ~pick_oh[0]);
    pick_left     = pick_mask & ~pick_oh[0] & ~pick_oh[1];

    for (int k = 0; k < PICKS; k++) begin
      off_t   off;
      page_t  base;
      count_t count;
      off   = '0;
      base  = '0;
      count = '0;
      for (int o = 0; o < OFFSETS; o++) begin
        if (pick_oh[k][o]) begin
          off |= off_t'(o);
          base |= i_res[o].base;
          count |= i_res[o].count;
        end
      end
      pick[k] = run_of(off, base, count);
    end
  end

  // Entry A issues the next page of the voxel in slot A
  logic  a_emit;
  pcnt_t a_use;

  assign a_emit = a_valid_r;
  assign a_use  = page_use(a_r.points, budget_r);

  // Entry B continues the chain of A or starts the queued voxel
  logic    b_exists;
  logic    b_emit;
  off_t    b_off;
  page_t   b_page;
  pcnt_t   b_points;
  budget_t b_left;
  pcnt_t   b_use;

  always_comb begin
    if (a_r.more) begin
      b_off    = a_r.off;
      b_page   = a_r.page + 1'b1;
      b_points = a_r.points2;
    end else begin
      b_off    = head_r.off;
      b_page   = head_r.page;
      b_points = head_r.points;
    end
    b_exists = a_r.more || head_valid_r;
    b_emit   = a_valid_r && b_exists && (budget_r > budget_t'(a_r.points));
    b_left   = budget_r - budget_t'(a_r.points);
    b_use    = page_use(b_points, b_left);
  end

  // Group end and cap, from the points of this step against the budget
  logic [PAGE_CNT_W:0] step_points;
  logic                remaining;
  logic                finish;
  logic                capped;

  always_comb begin
    step_points = (PAGE_CNT_W + 1)'(a_r.points) + (PAGE_CNT_W + 1)'(b_points);
    if (a_r.more) remaining = a_r.more2 || head_valid_r;
    else remaining = head_r.more || (rest_r != '0);

    if (b_emit) begin
      finish = !remaining || (budget_r <= budget_t'(step_points));
      capped = (budget_r <= budget_t'(step_points)) &&
          (remaining || (budget_r < budget_t'(step_points)));
    end else begin
      finish = 1'b1;
      capped = a_emit && (budget_r <= budget_t'(a_r.points)) &&
          (b_exists || (budget_r < budget_t'(a_r.points)));
    end
  end

  // Next state after a step that issues two pages and leaves work behind
  logic                     a_valid_nxt;
  run_t                     a_nxt;
  logic                     head_valid_nxt;
  run_t                     head_nxt;
  logic [      OFFSETS-1:0] rest_nxt;
  logic [GROUP_PAGES_W-1:0] npages_nxt;

  always_comb begin
    a_valid_nxt    = 1'b1;
    a_nxt          = a_r;
    head_valid_nxt = head_valid_r;
    head_nxt       = head_r;
    rest_nxt       = rest_r;
    if (a_r.more && a_r.more2) begin
      a_nxt = run_of(a_r.off, a_r.page + page_t'(2), a_r.rem - count_t'(2 * PAGE_POINTS));
    end else if (a_r.more || head_r.more) begin
      if (a_r.more) begin
        a_valid_nxt = head_valid_r;
        a_nxt       = head_r;
      end else begin
        a_nxt = run_of(head_r.off, head_r.page + 1'b1, head_r.rem - count_t'(PAGE_POINTS));
      end
      head_valid_nxt = pick_valid[0];
      head_nxt       = pick[0];
      rest_nxt       = rest_r & ~pick_oh[0];
    end else begin
      a_valid_nxt    = pick_valid[0];
      a_nxt          = pick[0];
      head_valid_nxt = pick_valid[1];
      head_nxt       = pick[1];
      rest_nxt       = pick_left;
    end
    npages_nxt = npages_r + GROUP_PAGES_W'(a_emit) + GROUP_PAGES_W'(b_emit);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      active_r <= 1'b0;
    end else if (load) begin
      active_r <= 1'b1;
    end else if (step && finish) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      a_valid_r    <= pick_valid[0];
      a_r          <= pick[0];
      head_valid_r <= pick_valid[1];
      head_r       <= pick[1];
      rest_r       <= pick_left;
      budget_r     <= BUDGET_FULL;
      npages_r     <= '0;
    end else if (step) begin
      a_valid_r    <= a_valid_nxt;
      a_r          <= a_nxt;
      head_valid_r <= head_valid_nxt;
      head_r       <= head_nxt;
      rest_r       <= rest_nxt;
      budget_r     <= b_left - budget_t'(b_use);
      npages_r     <= npages_nxt;
    end
  end

  // Beats and summaries leave through register slices
  page_pair_t  beat;
  group_info_t info;

  always_comb begin
    beat = '0;
    beat.valid = {b_emit, a_emit};
    beat.ent[0] = '{off: a_r.off, page: a_r.page, page_count: a_r.points, use_count: a_use};
    beat.ent[1] = '{off: b_off, page: b_page, page_count: b_points, use_count: b_use};
    beat.last = finish;
    info = '{n_pages: npages_nxt, capped: capped};
  end

  ty_skid #(
      .DATA_W($bits(page_pair_t))
  ) u_beat_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_clear),
      .i_valid(step && a_emit),
      .o_ready(beat_ready),
      .i_data (beat),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (o_beat)
  );

  ty_skid #(
      .DATA_W($bits(group_info_t))
  ) u_info_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_clear),
      .i_valid(step && finish),
      .o_ready(info_ready),
      .i_data (info),
      .o_valid(o_info_valid),
      .i_ready(i_info_ready),
      .o_data (o_info)
  );

  assign o_res_done = step && finish;

`ifndef SYNTHESIS
  a_page_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_info_valid |-> o_info.n_pages <= GROUP_PAGES_W'(MAX_GROUP_PAGES));

  // A group ends in the step that spends its budget
  a_budget_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) active_r |-> budget_r != '0);

  a_run_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    active_r && a_valid_r |-> a_r.rem != '0);

  // Queued voxels stay in offset order behind slot A
  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    active_r |-> (a_valid_r || !head_valid_r) && (head_valid_r || rest_r == '0));
`endif

endmodule
