// Cache slot ownership harness

module fv_kvc_tags
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
  input logic                           i_clk,
  input logic                           i_rst_n,
  input logic                           i_clear,
  input logic                           i_look_valid,
  input lookup_t                        i_look,
  input logic     [1:0]                 i_miss_room,
  input logic     [1:0]                 i_rel_valid,
  input logic     [1:0][SLOT_W-1:0]     i_rel_slot,
  input logic                           i_coord_done_valid,
  input logic     [SLOT_W-1:0]          i_coord_done_slot,
  input logic                           i_kv_done_valid,
  input logic     [SLOT_W-1:0]          i_kv_done_slot,
  input logic     [KVC_SLOTS-1:0][KEY_W-1:0] i_key
);

  localparam int unsigned PIN_LIMIT = (1 << PIN_W) - 4;

  typedef logic [KVC_SLOTS-1:0] slot_vec_t;

  logic                       look_ready;
  logic                       wr_valid;
  list_wr_t                   wr;
  logic      [1:0]            miss_valid;
  fill_req_t [1:0]            miss;
  slot_vec_t                  coord_ready;
  slot_vec_t                  kv_ready;

  // Unit under proof
  ty_kvc_tags u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_clear           (i_clear),
    .i_look_valid      (i_look_valid),
    .o_look_ready      (look_ready),
    .i_look            (i_look),
    .o_wr_valid        (wr_valid),
    .o_wr              (wr),
    .o_miss_valid      (miss_valid),
    .o_miss            (miss),
    .i_miss_room       (i_miss_room),
    .i_rel_valid       (i_rel_valid),
    .i_rel_slot        (i_rel_slot),
    .i_coord_done_valid(i_coord_done_valid),
    .i_coord_done_slot (i_coord_done_slot),
    .i_kv_done_valid   (i_kv_done_valid),
    .i_kv_done_slot    (i_kv_done_slot),
    .o_coord_ready     (coord_ready),
    .o_kv_ready        (kv_ready),
    .i_key             (i_key),
    .o_ref_valid       (),
    .o_ref_voxel       (),
    .o_take_valid      (),
    .o_take_slot       (),
    .o_alloc_valid     (),
    .o_alloc_slot      (),
    .o_alloc_off       (),
    .o_tag_valid       ()
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

  // Pair waiting for its decision, as the harness accepted it
  logic       pair_valid_r;
  page_pair_t pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pair_valid_r <= 1'b0;
    end else if (look_ready) begin
      pair_valid_r <= i_look_valid;
    end
    if (look_ready && i_look_valid) pair_r <= i_look.pair;
  end

  // Lanes that pin a slot this cycle, a hit where no miss is issued
  logic [1:0] take;
  logic [1:0] hit;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      take[i] = wr_valid && pair_valid_r && pair_r.valid[i];
      hit[i]  = take[i] && !miss_valid[i];
    end
  end

  // Reference slot state: pins from lookups, fills in flight, the page each slot holds
  logic  [KVC_SLOTS-1:0][PIN_W-1:0] pin_r;
  slot_vec_t                        fill_r;
  slot_vec_t                        held_r;
  page_t [KVC_SLOTS-1:0]            page_r;
  slot_vec_t                        free;
  slot_vec_t                        freed;
  logic                             calm;

  assign calm = i_rst_n && !i_clear;

  always_comb begin
    for (int s = 0; s < KVC_SLOTS; s++) begin
      logic [1:0] released;
      free[s]     = pin_r[s] == '0 && !fill_r[s];
      released[0] = i_rel_valid[0] && i_rel_slot[0] == SLOT_W'(s);
      released[1] = i_rel_valid[1] && i_rel_slot[1] == SLOT_W'(s);
      freed[s]    = calm && ((|released && pin_r[s] == PIN_W'(1) && !fill_r[s]) ||
                             (i_kv_done_valid && i_kv_done_slot == SLOT_W'(s) &&
                              pin_r[s] == PIN_W'(released[0]) + PIN_W'(released[1])));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pin_r  <= '0;
      fill_r <= '0;
      held_r <= '0;
    end else begin
      for (int s = 0; s < KVC_SLOTS; s++) begin
        pin_r[s] <= pin_r[s]
                  + PIN_W'(take[0] && wr.data[0].slot == SLOT_W'(s))
                  + PIN_W'(take[1] && wr.data[1].slot == SLOT_W'(s))
                  - PIN_W'(i_rel_valid[0] && i_rel_slot[0] == SLOT_W'(s))
                  - PIN_W'(i_rel_valid[1] && i_rel_slot[1] == SLOT_W'(s));
      end
      if (i_kv_done_valid) fill_r[i_kv_done_slot] <= 1'b0;
      for (int i = 0; i < 2; i++) begin
        if (miss_valid[i]) begin
          fill_r[miss[i].slot] <= 1'b1;
          held_r[miss[i].slot] <= 1'b1;
          page_r[miss[i].slot] <= miss[i].page;
        end
      end
    end
  end

  // Lookup pairs name two different pages
  f_pair_distinct :
  assume property (@(posedge i_clk) !calm || !i_look_valid || !(&i_look.pair.valid) ||
                   i_look.pair.ent[0].page != i_look.pair.ent[1].page);

  // Slots still in the release list or on their way into it
  slot_vec_t listed;

  always_comb begin
    listed = u_dut.u_lru.linked_r;
    for (int k = 0; k < 3; k++) begin
      if (u_dut.u_lru.link_valid_r[k]) listed[u_dut.u_lru.link_slot_r[k]] = 1'b1;
    end
  end

  // A release comes long after its lookup, so the unlink of a hit slot has finished
  for (genvar i = 0; i < 2; i++) begin : g_release
    f_rel_pinned :
    assume property (@(posedge i_clk) !calm || !i_rel_valid[i] ||
                     (pin_r[i_rel_slot[i]] != '0 && !listed[i_rel_slot[i]]));
  end
  f_rel_distinct :
  assume property (@(posedge i_clk) !calm || !(&i_rel_valid) || i_rel_slot[0] != i_rel_slot[1]);

  // End only fills in flight
  f_kv_done :
  assume property (@(posedge i_clk) !calm || !i_kv_done_valid || fill_r[i_kv_done_slot]);
  f_coord_done :
  assume property (@(posedge i_clk) !calm || !i_coord_done_valid || fill_r[i_coord_done_slot]);

  // Keep pins inside the counter, and clear only with no pin and no fill
  for (genvar s = 0; s < KVC_SLOTS; s++) begin : g_limit
    f_pin_limit :
    assume property (@(posedge i_clk) !calm || !i_look_valid || pin_r[s] < PIN_W'(PIN_LIMIT));
  end
  f_clear_quiet :
  assume property (@(posedge i_clk) !i_rst_n || !i_clear || (fill_r == '0 && free == '1));

  // Appends seen inside the unit
  slot_vec_t appended;
  logic      append_twice;

  always_comb begin
    appended     = '0;
    append_twice = 1'b0;
    for (int k = 0; k < 3; k++) begin
      if (u_dut.append[k]) begin
        append_twice = append_twice || appended[u_dut.append_slot[k]] ||
                       u_dut.free_slots[u_dut.append_slot[k]];
        appended[u_dut.append_slot[k]] = 1'b1;
      end
    end
  end

  // A page is held in one slot at most
  logic page_once;

  always_comb begin
    page_once = 1'b1;
    for (int s = 0; s < KVC_SLOTS; s++) begin
      for (int t = s + 1; t < KVC_SLOTS; t++) begin
        page_once = page_once && !(held_r[s] && held_r[t] && page_r[s] == page_r[t]);
      end
    end
  end

  // Ownership, in the prover's form
  for (genvar i = 0; i < 2; i++) begin : g_lane
    p_victim_free :
    assert property (@(posedge i_clk) !calm || !miss_valid[i] ||
                     (pin_r[miss[i].slot] == '0 && !fill_r[miss[i].slot]));
    p_miss_taken :
    assert property (@(posedge i_clk) !calm || !miss_valid[i] ||
                     (take[i] && wr.data[i].slot == miss[i].slot &&
                      miss[i].page == pair_r.ent[i].page));
    p_hit_page :
    assert property (@(posedge i_clk) !calm || !hit[i] ||
                     (held_r[wr.data[i].slot] && page_r[wr.data[i].slot] == pair_r.ent[i].page));
  end
  p_page_once :
  assert property (@(posedge i_clk) !calm || page_once);
  p_victims_distinct :
  assert property (@(posedge i_clk) !calm || !(&miss_valid) || miss[0].slot != miss[1].slot);
  p_lanes_distinct :
  assert property (@(posedge i_clk) !calm || !(&take) || wr.data[0].slot != wr.data[1].slot);
  p_free_exact :
  assert property (@(posedge i_clk) !calm || u_dut.free_slots == free);
  p_append_once :
  assert property (@(posedge i_clk) !calm || (!append_twice && appended == freed));

  // Invariants that make the proof inductive: the unit's slot state equals the reference, the
  // pair in the decision stage and its hits are the ones accepted, and the release list has
  // its shape with the free slots and queued unlinks in their places
  localparam int unsigned NODES = KVC_SLOTS + 1;

  logic [NODES-1:0][NODE_W-1:0]             next_links;
  logic [NODES-1:0][NODE_W-1:0]             prev_links;
  logic [1:0][2:0]                          q_count;
  logic [1:0][1:0]                          q_rd;
  logic [1:0][1:0]                          q_wr;
  logic [1:0][UNLINK_DEPTH-1:0][SLOT_W-1:0] q_mem;
  logic [KVC_SLOTS-1:0][PIN_W-1:0]          unit_pin;
  page_t [KVC_SLOTS-1:0]                    unit_page;
  slot_vec_t                                listable;
  slot_vec_t                                shape_free;
  slot_vec_t                                queued;
  logic                                     shape_ok;
  logic                                     slots_ok;
  logic                                     stage_ok;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    assign next_links[n] = u_dut.u_lru.next_r[n];
    assign prev_links[n] = u_dut.u_lru.prev_r[n];
  end

  for (genvar i = 0; i < 2; i++) begin : g_queue
    assign q_count[i] = u_dut.u_lru.g_unlink[i].u_unlink.count_r;
    assign q_rd[i]    = u_dut.u_lru.g_unlink[i].u_unlink.rd_ptr_r;
    assign q_wr[i]    = u_dut.u_lru.g_unlink[i].u_unlink.wr_ptr_r;
    for (genvar m = 0; m < UNLINK_DEPTH; m++) begin : g_entry
      assign q_mem[i][m] = u_dut.u_lru.g_unlink[i].u_unlink.mem_r[m];
    end
  end

  for (genvar s = 0; s < KVC_SLOTS; s++) begin : g_slot
    assign unit_pin[s]  = u_dut.pin_r[s];
    assign unit_page[s] = u_dut.tag_r[s];
  end

  fv_lru_shape u_shape (
    .i_next        (next_links),
    .i_prev        (prev_links),
    .i_linked      (u_dut.u_lru.linked_r),
    .i_listed      (u_dut.u_lru.listed_r),
    .i_head_hot    (u_dut.u_lru.head_hot_r),
    .i_tail_hot    (u_dut.u_lru.tail_hot_r),
    .i_empty       (u_dut.u_lru.empty_r),
    .i_link_valid  (u_dut.u_lru.link_valid_r),
    .i_link_slot   (u_dut.u_lru.link_slot_r),
    .i_link_hot    (u_dut.u_lru.link_hot_r),
    .i_front_valid (u_dut.u_lru.front_valid_r),
    .i_front_slot  (u_dut.u_lru.front_slot_r),
    .i_front_hot   (u_dut.u_lru.front_hot_r),
    .i_q_count     (q_count),
    .i_q_rd        (q_rd),
    .i_q_wr        (q_wr),
    .i_q_mem       (q_mem),
    .i_push_valid  (u_dut.u_lru.unlink_push_r),
    .i_push_slot   (u_dut.u_lru.unlink_push_slot_r),
    .i_unlink_valid(u_dut.u_lru.unlink_next_valid_r),
    .i_unlink_slot (u_dut.u_lru.unlink_next_r),
    .i_unlink_hot  (u_dut.u_lru.unlink_hot_r),
    .o_listable    (listable),
    .o_free        (shape_free),
    .o_queued      (queued),
    .o_ok          (shape_ok)
  );

  always_comb begin
    slots_ok = unit_pin == pin_r && u_dut.busy_r == fill_r && u_dut.tag_valid_r == held_r &&
               (fill_r & ~held_r) == '0;
    for (int s = 0; s < KVC_SLOTS; s++) begin
      slots_ok = slots_ok && pin_r[s] <= PIN_W'(PIN_LIMIT + 1) &&
                 (!pair_valid_r || pin_r[s] <= PIN_W'(PIN_LIMIT)) &&
                 (!held_r[s] || unit_page[s] == page_r[s]);
    end
    stage_ok = u_dut.l1_valid_r == pair_valid_r &&
               (!pair_valid_r || u_dut.l1_r.pair == pair_r) &&
               (!pair_valid_r || !(&pair_r.valid) || pair_r.ent[0].page != pair_r.ent[1].page);
    for (int i = 0; i < 2; i++) begin
      stage_ok = stage_ok && (!pair_valid_r ||
                              ((u_dut.l1_hit_r[i] & (u_dut.l1_hit_r[i] - 1'b1)) == '0 &&
                               (u_dut.l1_hit_r[i] == '0 || pair_r.valid[i])));
      for (int s = 0; s < KVC_SLOTS; s++) begin
        stage_ok = stage_ok && (!pair_valid_r || !u_dut.l1_hit_r[i][s] ||
                                (held_r[s] && page_r[s] == pair_r.ent[i].page));
        stage_ok = stage_ok && (!pair_valid_r || !pair_r.valid[i] || u_dut.l1_hit_r[i] != '0 ||
                                !held_r[s] || page_r[s] != pair_r.ent[i].page);
      end
    end
  end

  h_shape :
  assert property (@(posedge i_clk) !calm ||
                   (shape_ok && shape_free == free && listed == listable && (queued & free) == '0 &&
                    (listable & fill_r) == '0));
  h_slots :
  assert property (@(posedge i_clk) !calm || slots_ok);
  h_stage :
  assert property (@(posedge i_clk) !calm || stage_ok);

`ifndef FORMAL
  // The same properties as concurrent assertions
  s_shape :
  assert property (@(posedge i_clk) disable iff (!calm)
    shape_ok && shape_free == free && listed == listable && (queued & free) == '0 &&
    (listable & fill_r) == '0);
  s_slots :
  assert property (@(posedge i_clk) disable iff (!calm) slots_ok);
  s_stage :
  assert property (@(posedge i_clk) disable iff (!calm) stage_ok);
  for (genvar i = 0; i < 2; i++) begin : g_lane_sva
    s_victim_free :
    assert property (@(posedge i_clk) disable iff (!calm)
      miss_valid[i] |-> pin_r[miss[i].slot] == '0 && !fill_r[miss[i].slot]);
    s_miss_taken :
    assert property (@(posedge i_clk) disable iff (!calm)
      miss_valid[i] |-> take[i] && wr.data[i].slot == miss[i].slot &&
                        miss[i].page == pair_r.ent[i].page);
    s_hit_page :
    assert property (@(posedge i_clk) disable iff (!calm)
      hit[i] |-> held_r[wr.data[i].slot] && page_r[wr.data[i].slot] == pair_r.ent[i].page);
  end
  s_page_once :
  assert property (@(posedge i_clk) disable iff (!calm) page_once);
  s_victims_distinct :
  assert property (@(posedge i_clk) disable iff (!calm)
    &miss_valid |-> miss[0].slot != miss[1].slot);
  s_lanes_distinct :
  assert property (@(posedge i_clk) disable iff (!calm)
    &take |-> wr.data[0].slot != wr.data[1].slot);
  s_free_exact :
  assert property (@(posedge i_clk) disable iff (!calm) u_dut.free_slots == free);
  s_append_once :
  assert property (@(posedge i_clk) disable iff (!calm) !append_twice && appended == freed);
`endif

endmodule
