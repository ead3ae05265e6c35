// Tag array, pin counts and slot state

module ty_kvc_tags
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input  logic    i_look_valid,
    output logic    o_look_ready,
    input  lookup_t i_look,

    output logic     o_wr_valid,
    output list_wr_t o_wr,

    output logic      [1:0] o_miss_valid,
    output fill_req_t [1:0] o_miss,
    input  logic      [1:0] i_miss_room,

    input logic [1:0]             i_rel_valid,
    input logic [1:0][SLOT_W-1:0] i_rel_slot,

    input logic              i_coord_done_valid,
    input logic [SLOT_W-1:0] i_coord_done_slot,
    input logic              i_kv_done_valid,
    input logic [SLOT_W-1:0] i_kv_done_slot,

    output logic [KVC_SLOTS-1:0] o_coord_ready,
    output logic [KVC_SLOTS-1:0] o_kv_ready,

    input  logic       [KVC_SLOTS-1:0][   KEY_W-1:0] i_key,
    output logic                                     o_ref_valid,
    output voxel_key_t                               o_ref_voxel,
    output logic       [          1:0]               o_take_valid,
    output logic       [          1:0][  SLOT_W-1:0] o_take_slot,
    output logic       [          1:0]               o_alloc_valid,
    output logic       [          1:0][  SLOT_W-1:0] o_alloc_slot,
    output logic       [          1:0][OFFSET_W-1:0] o_alloc_off,
    output logic       [KVC_SLOTS-1:0]               o_tag_valid
);

  typedef logic [KVC_SLOTS-1:0] slot_vec_t;
  typedef logic [SLOT_W-1:0] slot_t;


  // Slot state
  page_t                            tag_r         [KVC_SLOTS];
  slot_vec_t                        tag_valid_r;
  logic      [PIN_W-1:0]            pin_r         [KVC_SLOTS];
  logic      [PIN_W-1:0]            pin_nxt       [KVC_SLOTS];
  slot_vec_t                        busy_r;
  slot_vec_t                        busy_nxt;
  slot_vec_t                        coord_ready_r;
  slot_vec_t                        kv_ready_r;

  // Decision stage
  logic                             l1_valid_r;
  lookup_t                          l1_r;
  slot_vec_t [      1:0]            l1_hit_r;
  slot_vec_t [      1:0]            hit_nxt;

  logic      [      1:0]            lane_valid;
  logic      [      1:0]            hit;
  slot_t     [      1:0]            hit_slot;
  logic      [      1:0]            miss;
  logic      [      1:0][FRONT-1:0] hit_front;
  logic      [      1:0]            pick;
  logic      [      1:0]            pick_ok;
  slot_t     [      1:0]            victim;
  slot_t     [      1:0]            slot;
  logic      [      1:0]            alloc;
  logic      [      1:0]            take;
  logic      [      2:0]            append;
  slot_t     [      2:0]            append_slot;
  logic                             stall;
  logic                             unlink_room;
  logic                             fire;

  logic      [FRONT-1:0]            front_valid;
  slot_t     [FRONT-1:0]            front_slot;
  slot_vec_t [FRONT-1:0]            front_hot;
  slot_vec_t [      1:0]            victim_hot;
  slot_vec_t [      1:0]            slot_hot;
  logic      [FRONT-1:0]            front_alloc;
  logic      [      1:0][FRONT-1:0] front_fwd;
  logic      [      1:0][      1:0] page_same;
  slot_vec_t                        free_slots;

  // Free list
  ty_kvc_lru u_lru (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_take_valid  (take),
      .i_take_slot   (slot),
      .i_take_hit    (l1_hit_r),
      .i_append_valid(append),
      .i_append_slot (append_slot),
      .i_key         (i_key),
      .o_unlink_room (unlink_room),
      .o_front_valid (front_valid),
      .o_front_slot  (front_slot),
      .o_front_hot   (front_hot),
      .o_free        (free_slots)
  );

  // Encode the hits of each lane
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      lane_valid[i] = l1_valid_r && l1_r.pair.valid[i];
      hit[i]        = |l1_hit_r[i];
      miss[i]       = lane_valid[i] && !hit[i];
      hit_slot[i]   = '0;
      for (int s = 0; s < KVC_SLOTS; s++) begin
        if (l1_hit_r[i][s]) hit_slot[i] = hit_slot[i] | slot_t'(s);
      end
      // Match the hits against one-hot front entries, which keeps a wide mux off the stall
      for (int f = 0; f < FRONT; f++) hit_front[i][f] = |(l1_hit_r[i] & front_hot[f]);
    end
  end

  // Pick victims from the front entries, skipping one that the other lane hits
  assign pick[0] = hit_front[1][0];
  assign pick[1] = miss[0] || hit_front[0][0];
  assign pick_ok[0] = front_valid[pick[0]];
  assign pick_ok[1] = front_valid[pick[1]];
  assign victim[0] = front_slot[pick[0]];
  assign victim[1] = front_slot[pick[1]];
  assign victim_hot[0] = front_hot[pick[0]];
  assign victim_hot[1] = front_hot[pick[1]];

  assign stall = !unlink_room
              || (miss[0] && !(pick_ok[0] && i_miss_room[0]))
              || (miss[1] && !(pick_ok[1] && i_miss_room[1]));
  assign fire = l1_valid_r && !stall;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      slot[i] = hit[i] ? hit_slot[i] : victim[i];
      slot_hot[i] = hit[i] ? l1_hit_r[i] : victim_hot[i];
      alloc[i] = fire && miss[i];
      take[i] = fire && lane_valid[i];
    end
  end

  // Compare the next pair, forwarding the allocations made this cycle. The next pair is loaded
  // only when the stage fires or is empty, so each miss is forwarded as if the stage fires, and the
  // stall stays off the hit vectors.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int k = 0; k < 2; k++) begin
        page_same[i][k] = i_look.pair.ent[i].page == l1_r.pair.ent[k].page;
      end
    end
    for (int f = 0; f < FRONT; f++) begin
      front_alloc[f] = (miss[0] && pick[0] == 1'(f)) || (miss[1] && pick[1] == 1'(f));
      for (int i = 0; i < 2; i++) begin
        front_fwd[i][f] = (miss[0] && pick[0] == 1'(f) && page_same[i][0])
                       || (miss[1] && pick[1] == 1'(f) && page_same[i][1]);
      end
    end
    for (int i = 0; i < 2; i++) begin
      for (int s = 0; s < KVC_SLOTS; s++) begin
        logic evicted;
        logic forwarded;
        evicted   = 1'b0;
        forwarded = 1'b0;
        for (int f = 0; f < FRONT; f++) begin
          evicted   = evicted || (front_hot[f][s] && front_alloc[f]);
          forwarded = forwarded || (front_hot[f][s] && front_fwd[i][f]);
        end
        hit_nxt[i][s] = i_look.pair.valid[i]
                     && ((tag_valid_r[s] && tag_r[s] == i_look.pair.ent[i].page && !evicted)
                         || forwarded);
      end
    end
  end

  assign o_look_ready = !l1_valid_r || fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      l1_valid_r <= 1'b0;
    end else if (o_look_ready) begin
      l1_valid_r <= i_look_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_look_ready && i_look_valid) begin
      l1_r     <= i_look;
      l1_hit_r <= hit_nxt;
    end
  end

  // Count pins; a fill holds the busy bit instead of a pin
  always_comb begin
    for (int s = 0; s < KVC_SLOTS; s++) begin
      pin_nxt[s] = pin_r[s]
                 + PIN_W'(take[0] && slot_hot[0][s])
                 + PIN_W'(take[1] && slot_hot[1][s])
                 - PIN_W'(i_rel_valid[0] && i_rel_slot[0] == slot_t'(s))
                 - PIN_W'(i_rel_valid[1] && i_rel_slot[1] == slot_t'(s));
      busy_nxt[s] = (alloc[0] && victim_hot[0][s])
                 || (alloc[1] && victim_hot[1][s])
                 || (busy_r[s] && !(i_kv_done_valid && i_kv_done_slot == slot_t'(s)));
    end
  end

  // Append slots that lose their last pin or their fill; a lookup that pins one in the same
  // cycle unlinks it again in the next
  assign append_slot[0] = i_rel_slot[0];
  assign append_slot[1] = i_rel_slot[1];
  assign append_slot[2] = i_kv_done_slot;
  assign append[0] = i_rel_valid[0] && pin_r[i_rel_slot[0]] == PIN_W'(1) && !busy_r[i_rel_slot[0]];
  assign append[1] = i_rel_valid[1] && pin_r[i_rel_slot[1]] == PIN_W'(1) && !busy_r[i_rel_slot[1]];
  assign append[2] = i_kv_done_valid
                  && pin_r[i_kv_done_slot] == PIN_W'(i_rel_valid[0] && i_rel_slot[0] == i_kv_done_slot)
                                            + PIN_W'(i_rel_valid[1] && i_rel_slot[1] == i_kv_done_slot);

  // Slot state update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tag_valid_r   <= '0;
      busy_r        <= '0;
      coord_ready_r <= '0;
      kv_ready_r    <= '0;
      for (int s = 0; s < KVC_SLOTS; s++) pin_r[s] <= '0;
    end else begin
      busy_r <= busy_nxt;
      for (int s = 0; s < KVC_SLOTS; s++) pin_r[s] <= pin_nxt[s];
      if (i_coord_done_valid) coord_ready_r[i_coord_done_slot] <= 1'b1;
      if (i_kv_done_valid) kv_ready_r[i_kv_done_slot] <= 1'b1;
      for (int i = 0; i < 2; i++) begin
        for (int s = 0; s < KVC_SLOTS; s++) begin
          if (alloc[i] && victim_hot[i][s]) begin
            tag_valid_r[s]   <= 1'b1;
            coord_ready_r[s] <= 1'b0;
            kv_ready_r[s]    <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int s = 0; s < KVC_SLOTS; s++) begin
        if (alloc[i] && victim_hot[i][s]) tag_r[s] <= l1_r.pair.ent[i].page;
      end
    end
  end

  // Page list write and fill requests
  always_comb begin
    o_wr_valid = fire;
    o_wr.row   = l1_r.row;
    o_wr.last  = l1_r.pair.last;
    o_wr.group = l1_r.group;
    for (int i = 0; i < 2; i++) begin
      o_wr.data[i].slot      = slot[i];
      o_wr.data[i].use_count = l1_r.pair.ent[i].use_count;
      o_wr.data[i].off       = l1_r.pair.ent[i].off;
      o_miss_valid[i]        = alloc[i];
      o_miss[i].slot         = victim[i];
      o_miss[i].page         = l1_r.pair.ent[i].page;
      o_miss[i].count        = l1_r.pair.ent[i].page_count;
    end
  end

  assign o_coord_ready = coord_ready_r;
  assign o_kv_ready    = kv_ready_r;

  // Slot events for the next-use keys
  assign o_ref_valid   = fire;
  assign o_ref_voxel   = l1_r.voxel;
  assign o_take_valid  = take;
  assign o_take_slot   = slot;
  assign o_alloc_valid = alloc;
  assign o_alloc_slot  = victim;
  assign o_tag_valid   = tag_valid_r;

  always_comb begin
    for (int i = 0; i < 2; i++) o_alloc_off[i] = l1_r.pair.ent[i].off;
  end

`ifndef SYNTHESIS
  // DR-01 and DR-03: a victim has no pin and no fill in flight
  for (genvar i = 0; i < 2; i++) begin : g_lane_check
    a_victim_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      alloc[i] |-> pin_r[victim[i]] == '0 && !busy_r[victim[i]]);
    a_hit_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      take[i] && hit[i] |-> tag_valid_r[hit_slot[i]] && tag_r[hit_slot[i]] == l1_r.pair.ent[i].page);
    a_hit_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) l1_valid_r |-> $onehot0(
        l1_hit_r[i]
    ));
    a_release_pinned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rel_valid[i] |-> tag_valid_r[i_rel_slot[i]]);
  end
  a_victims_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    &alloc |-> victim[0] != victim[1]);
  for (genvar i = 0; i < 2; i++) begin : g_hot_check
    a_slot_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      take[i] |-> slot_hot[i] == slot_vec_t'(1) << slot[i]);
  end
  a_lanes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) &take |-> slot[0] != slot[1]);
  a_kv_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_kv_done_valid |-> busy_r[i_kv_done_slot]);
  a_coord_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_coord_done_valid |-> busy_r[i_coord_done_slot]);
  a_rel_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    &i_rel_valid |-> i_rel_slot[0] != i_rel_slot[1]);
  for (genvar s = 0; s < KVC_SLOTS; s++) begin : g_free_check
    a_free_listed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      free_slots[s] == (pin_r[s] == '0 && !busy_r[s]));
  end
  for (genvar s = 0; s < KVC_SLOTS; s++) begin : g_pin_check
    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      {1'b0, pin_r[s]} + (PIN_W + 1)'(take[0] && slot[0] == slot_t'(s))
        + (PIN_W + 1)'(take[1] && slot[1] == slot_t'(s))
      >= (PIN_W + 1)'(i_rel_valid[0] && i_rel_slot[0] == slot_t'(s))
        + (PIN_W + 1)'(i_rel_valid[1] && i_rel_slot[1] == slot_t'(s)));
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      pin_r[s] < PIN_W'((1 << PIN_W) - 2));
  end
`endif

endmodule
