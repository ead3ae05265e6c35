// Release list harness

module fv_lru
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
  input logic                      i_clk,
  input logic                      i_rst_n,
  input logic                      i_clear,
  input logic [1:0]                i_take_valid,
  input logic [1:0][SLOT_W-1:0]    i_take_slot,
  input logic [1:0]                i_take_is_hit,
  input logic [2:0]                i_append_valid,
  input logic [2:0][SLOT_W-1:0]    i_append_slot,
  input logic [KVC_SLOTS-1:0][KEY_W-1:0] i_key
);

  typedef logic [KVC_SLOTS-1:0] slot_vec_t;

  logic                        unlink_room;
  logic [FRONT-1:0]            front_valid;
  logic [FRONT-1:0][SLOT_W-1:0] front_slot;
  slot_vec_t                   free;
  logic [1:0][KVC_SLOTS-1:0]   take_hit;

  // A hit names its slot in the hit vector, an allocation leaves the vector empty
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      take_hit[i] = i_take_is_hit[i] ? slot_vec_t'(1) << i_take_slot[i] : '0;
    end
  end

  // Unit under proof
  ty_kvc_lru u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_clear       (i_clear),
    .i_take_valid  (i_take_valid),
    .i_take_slot   (i_take_slot),
    .i_take_hit    (take_hit),
    .i_append_valid(i_append_valid),
    .i_append_slot (i_append_slot),
    .i_key         (i_key),
    .o_unlink_room (unlink_room),
    .o_front_valid (front_valid),
    .o_front_slot  (front_slot),
    .o_free        (free)
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

  // Pinned slots: taken and not yet released
  slot_vec_t pinned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pinned_r <= '0;
    end else begin
      for (int k = 0; k < 3; k++) if (i_append_valid[k]) pinned_r[i_append_slot[k]] <= 1'b0;
      for (int i = 0; i < 2; i++) if (i_take_valid[i]) pinned_r[i_take_slot[i]] <= 1'b1;
    end
  end

  // Slots still linked in the list, from the unit's own removals
  slot_vec_t linked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      linked_r <= '1;
    end else begin
      if (u_dut.rm_valid) linked_r[u_dut.rm_node[SLOT_W-1:0]] <= 1'b0;
      for (int k = 0; k < 3; k++) if (i_append_valid[k]) linked_r[i_append_slot[k]] <= 1'b1;
    end
  end

  // Callers: allocate only front slots, take with room, release only pinned slots whose unlink
  // has finished, once a cycle
  logic calm;

  assign calm = i_rst_n && !i_clear;

  for (genvar i = 0; i < 2; i++) begin : g_take
    f_alloc_front :
    assume property (@(posedge i_clk) !calm || !i_take_valid[i] || i_take_is_hit[i] ||
                     (front_valid[0] && front_slot[0] == i_take_slot[i]) ||
                     (front_valid[1] && front_slot[1] == i_take_slot[i]));
    f_take_room :
    assume property (@(posedge i_clk) !calm || !i_take_valid[i] || unlink_room);
  end
  f_take_distinct :
  assume property (@(posedge i_clk) !calm || !(&i_take_valid) || i_take_slot[0] != i_take_slot[1]);
  for (genvar k = 0; k < 3; k++) begin : g_append
    f_append_pinned :
    assume property (@(posedge i_clk) !calm || !i_append_valid[k] ||
                     (pinned_r[i_append_slot[k]] && !linked_r[i_append_slot[k]] &&
                      !(i_take_valid[0] && i_take_slot[0] == i_append_slot[k]) &&
                      !(i_take_valid[1] && i_take_slot[1] == i_append_slot[k])));
    for (genvar m = 0; m < k; m++) begin : g_pair
      f_append_distinct :
      assume property (@(posedge i_clk) !calm || !(i_append_valid[k] && i_append_valid[m]) ||
                       i_append_slot[k] != i_append_slot[m]);
    end
  end

  // Properties in the prover's form
  p_free_exact :
  assert property (@(posedge i_clk) !i_rst_n || free == ~pinned_r);
  p_front_packed :
  assert property (@(posedge i_clk) !i_rst_n || !front_valid[1] || front_valid[0]);
  p_front_distinct :
  assert property (@(posedge i_clk) !i_rst_n || !(&front_valid) || front_slot[0] != front_slot[1]);
  for (genvar f = 0; f < FRONT; f++) begin : g_front
    p_victim_unpinned :
    assert property (@(posedge i_clk) !i_rst_n || !front_valid[f] || !pinned_r[front_slot[f]]);
`ifndef FORMAL
    s_victim_unpinned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      front_valid[f] |-> !pinned_r[front_slot[f]]);
`endif
  end

  // Invariants that make the proof inductive: the list is one ring through the sentinel that
  // holds exactly the linked slots, every slot is in one place, and queued unlinks are pinned
  localparam int unsigned NODES = KVC_SLOTS + 1;

  logic [NODES-1:0][NODE_W-1:0]               next_links;
  logic [NODES-1:0][NODE_W-1:0]               prev_links;
  logic [1:0][2:0]                            q_count;
  logic [1:0][1:0]                            q_rd;
  logic [1:0][1:0]                            q_wr;
  logic [1:0][UNLINK_DEPTH-1:0][SLOT_W-1:0]   q_mem;
  slot_vec_t                                  listable;
  slot_vec_t                                  shape_free;
  slot_vec_t                                  queued;
  logic                                       shape_ok;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    assign next_links[n] = u_dut.next_r[n];
    assign prev_links[n] = u_dut.prev_r[n];
  end

  for (genvar i = 0; i < 2; i++) begin : g_queue
    assign q_count[i] = u_dut.g_unlink[i].u_unlink.count_r;
    assign q_rd[i]    = u_dut.g_unlink[i].u_unlink.rd_ptr_r;
    assign q_wr[i]    = u_dut.g_unlink[i].u_unlink.wr_ptr_r;
    for (genvar m = 0; m < UNLINK_DEPTH; m++) begin : g_entry
      assign q_mem[i][m] = u_dut.g_unlink[i].u_unlink.mem_r[m];
    end
  end

  fv_lru_shape u_shape (
    .i_next       (next_links),
    .i_prev       (prev_links),
    .i_linked     (u_dut.linked_r),
    .i_listed     (u_dut.listed_r),
    .i_head_hot   (u_dut.head_hot_r),
    .i_tail_hot   (u_dut.tail_hot_r),
    .i_empty      (u_dut.empty_r),
    .i_link_valid (u_dut.link_valid_r),
    .i_link_slot  (u_dut.link_slot_r),
    .i_link_hot   (u_dut.link_hot_r),
    .i_front_valid(front_valid),
    .i_front_slot (front_slot),
    .i_front_hot  (u_dut.front_hot_r),
    .i_q_count    (q_count),
    .i_q_rd       (q_rd),
    .i_q_wr       (q_wr),
    .i_q_mem      (q_mem),
    .i_push_valid (u_dut.unlink_push_r),
    .i_push_slot  (u_dut.unlink_push_slot_r),
    .i_unlink_valid(u_dut.unlink_next_valid_r),
    .i_unlink_slot(u_dut.unlink_next_r),
    .i_unlink_hot (u_dut.unlink_hot_r),
    .o_listable   (listable),
    .o_free       (shape_free),
    .o_queued     (queued),
    .o_ok         (shape_ok)
  );

`ifndef BOUNDED
  h_shape :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (shape_ok && linked_r == listable && (queued & ~pinned_r) == '0));
`endif

`ifndef FORMAL
  // The same properties as concurrent assertions
  s_free_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free == ~pinned_r);
  s_front_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) front_valid[1] |-> front_valid[0]);
  s_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shape_ok && linked_r == listable && (queued & ~pinned_r) == '0);
  s_front_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &front_valid |-> front_slot[0] != front_slot[1]);
`endif

endmodule
