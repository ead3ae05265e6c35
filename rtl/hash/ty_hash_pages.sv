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
  localparam logic [BUDGET_W-1:0] BUDGET_FULL = BUDGET_W'(MAX_CAND);

  typedef logic [OFFSET_W-1:0] off_t;
  typedef logic [BUDGET_W-1:0] budget_t;
  typedef logic [PAGE_CNT_W-1:0] pcnt_t;

  logic                        active_r;
  logic    [      OFFSETS-1:0] mask_r;
  logic                        cur_valid_r;
  off_t                        cur_off_r;
  page_t                       cur_page_r;
  count_t                      cur_rem_r;
  budget_t                     budget_r;
  logic    [GROUP_PAGES_W-1:0] npages_r;
  logic                        step;
  logic                        load;

  assign load = !active_r && i_res_valid;
  assign step = active_r && i_beat_ready && i_info_ready;

  // First two voxels not yet started
  logic [OFFSETS-1:0] first_oh;
  logic [OFFSETS-1:0] rest;
  logic [OFFSETS-1:0] second_oh;
  off_t first_off;
  off_t second_off;
  voxel_hit_t first_res;
  voxel_hit_t second_res;

  always_comb begin
    first_oh   = mask_r & (~mask_r + 1'b1);
    rest       = mask_r & ~first_oh;
    second_oh  = rest & (~rest + 1'b1);
    first_off  = '0;
    second_off = '0;
    first_res  = '0;
    second_res = '0;
    for (int o = 0; o < OFFSETS; o++) begin
      if (first_oh[o]) first_off = off_t'(o);
      if (second_oh[o]) second_off = off_t'(o);
      if (first_oh[o]) first_res |= i_res[o];
      if (second_oh[o]) second_res |= i_res[o];
    end
  end

  // Page budget rule: a page takes what is left of the 256 candidates
  function automatic pcnt_t page_points(count_t remaining);
    return (remaining > count_t'(PAGE_POINTS)) ? pcnt_t'(PAGE_POINTS) : pcnt_t'(remaining);
  endfunction

  function automatic pcnt_t page_use(pcnt_t points, budget_t budget);
    return (budget_t'(points) > budget) ? pcnt_t'(budget) : points;
  endfunction

  // Entry A
  off_t    a_off;
  page_t   a_page;
  count_t  a_rem;
  logic    a_stream;
  logic    a_more;
  logic    a_emit;
  pcnt_t   a_points;
  pcnt_t   a_use;
  budget_t a_budget;

  always_comb begin
    a_off    = cur_valid_r ? cur_off_r : first_off;
    a_page   = cur_valid_r ? cur_page_r : first_res.base;
    a_rem    = cur_valid_r ? cur_rem_r : first_res.count;
    a_stream = cur_valid_r || (|mask_r);
    a_more   = a_rem > count_t'(PAGE_POINTS);
    a_emit   = a_stream && (budget_r != '0);
    a_points = page_points(a_rem);
    a_use    = page_use(a_points, budget_r);
    a_budget = budget_r - budget_t'(a_use);
  end

  // Entry B continues the chain of A or starts the next voxel
  off_t    b_next_off;
  logic    b_next_exists;
  logic [OFFSETS-1:0] b_next_oh;
  off_t    b_off;
  page_t   b_page;
  count_t  b_rem;
  logic    b_stream;
  logic    b_more;
  logic    b_emit;
  pcnt_t   b_points;
  pcnt_t   b_use;
  budget_t b_budget;

  always_comb begin
    b_next_off    = cur_valid_r ? first_off : second_off;
    b_next_oh     = cur_valid_r ? first_oh : second_oh;
    b_next_exists = |b_next_oh;
    if (a_more) begin
      b_off  = a_off;
      b_page = a_page + 1'b1;
      b_rem  = a_rem - count_t'(PAGE_POINTS);
    end else begin
      b_off  = b_next_off;
      b_page = cur_valid_r ? first_res.base : second_res.base;
      b_rem  = cur_valid_r ? first_res.count : second_res.count;
    end
    b_stream = a_more || b_next_exists;
    b_more   = b_rem > count_t'(PAGE_POINTS);
    b_emit   = a_emit && b_stream && (a_budget != '0);
    b_points = page_points(b_rem);
    b_use    = page_use(b_points, a_budget);
    b_budget = a_budget - budget_t'(b_use);
  end

  // Next state
  logic [OFFSETS-1:0] mask_nxt;
  logic cur_valid_nxt;
  off_t cur_off_nxt;
  page_t cur_page_nxt;
  count_t cur_rem_nxt;
  budget_t budget_nxt;
  logic finish;
  logic capped;
  logic [GROUP_PAGES_W-1:0] npages_nxt;

  always_comb begin
    mask_nxt = mask_r;
    if (a_emit && !cur_valid_r) mask_nxt &= ~first_oh;
    if (b_emit && !a_more) mask_nxt &= ~b_next_oh;

    cur_valid_nxt = cur_valid_r;
    cur_off_nxt   = cur_off_r;
    cur_page_nxt  = cur_page_r;
    cur_rem_nxt   = cur_rem_r;
    budget_nxt    = budget_r;
    if (b_emit) begin
      cur_valid_nxt = b_more;
      cur_off_nxt   = b_off;
      cur_page_nxt  = b_page + 1'b1;
      cur_rem_nxt   = b_rem - count_t'(PAGE_POINTS);
      budget_nxt    = b_budget;
    end else if (a_emit) begin
      cur_valid_nxt = a_more;
      cur_off_nxt   = a_off;
      cur_page_nxt  = a_page + 1'b1;
      cur_rem_nxt   = a_rem - count_t'(PAGE_POINTS);
      budget_nxt    = a_budget;
    end

    finish = !(cur_valid_nxt || (|mask_nxt)) || (budget_nxt == '0);
    capped = (budget_nxt == '0) &&
        (cur_valid_nxt || (|mask_nxt) || (a_emit && a_use != a_points) ||
         (b_emit && b_use != b_points));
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
      for (int o = 0; o < OFFSETS; o++) mask_r[o] <= i_res[o].hit;
      cur_valid_r <= 1'b0;
      budget_r    <= BUDGET_FULL;
      npages_r    <= '0;
    end else if (step) begin
      mask_r      <= mask_nxt;
      cur_valid_r <= cur_valid_nxt;
      cur_off_r   <= cur_off_nxt;
      cur_page_r  <= cur_page_nxt;
      cur_rem_r   <= cur_rem_nxt;
      budget_r    <= budget_nxt;
      npages_r    <= npages_nxt;
    end
  end

  // Outputs go straight into the unit's FIFOs
  always_comb begin
    o_beat = '0;
    o_beat.valid = {b_emit, a_emit};
    o_beat.ent[0] = '{off: a_off, page: a_page, page_count: a_points, use_count: a_use};
    o_beat.ent[1] = '{off: b_off, page: b_page, page_count: b_points, use_count: b_use};
    o_beat.last = finish;
  end

  assign o_beat_valid = step && a_emit;
  assign o_info_valid = step && finish;
  assign o_info       = '{n_pages: npages_nxt, capped: capped};
  assign o_res_done   = step && finish;

`ifndef SYNTHESIS
  a_page_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_info_valid |-> o_info.n_pages <= GROUP_PAGES_W'(MAX_GROUP_PAGES));

  a_cur_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    active_r && cur_valid_r |-> cur_rem_r != '0);
`endif

endmodule
