// Release-order list of unpinned slots

module ty_kvc_lru
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic [          1:0]                i_take_valid,
    input logic [          1:0][   SLOT_W-1:0] i_take_slot,
    input logic [          1:0][KVC_SLOTS-1:0] i_take_hit,
    input logic [          2:0]                i_append_valid,
    input logic [          2:0][   SLOT_W-1:0] i_append_slot,
    input logic [KVC_SLOTS-1:0][    KEY_W-1:0] i_key,

    output logic                                o_unlink_room,
    output logic [    FRONT-1:0]                o_front_valid,
    output logic [    FRONT-1:0][   SLOT_W-1:0] o_front_slot,
    output logic [    FRONT-1:0][KVC_SLOTS-1:0] o_front_hot,
    output logic [KVC_SLOTS-1:0]                o_free
);

  // Node KVC_SLOTS is the sentinel, so the list is circular and has no end cases
  localparam int unsigned NODES = KVC_SLOTS + 1;
  localparam logic [NODE_W-1:0] SENTINEL = NODE_W'(KVC_SLOTS);
  localparam int unsigned APPENDS = 3;

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [KVC_SLOTS-1:0] slot_vec_t;
  typedef logic [NODES-1:0] node_vec_t;

  // Links, with both ends of the list also kept one-hot
  node_t                 next_r          [NODES];
  node_t                 prev_r          [NODES];
  node_t                 next_nxt        [NODES];
  node_t                 prev_nxt        [NODES];
  slot_vec_t             linked_r;
  slot_vec_t             linked_nxt;
  slot_vec_t             head_hot_r;
  slot_vec_t             head_hot_nxt;
  node_vec_t             tail_hot_r;
  node_vec_t             tail_hot_nxt;
  logic                  empty_r;
  logic                  empty_nxt;

  // Listed slots that no lookup has pinned since they were appended
  slot_vec_t             listed_r;
  slot_vec_t             listed_nxt;

  // Front entries, already taken off the list, with a one-hot copy that is zero when empty
  logic      [FRONT-1:0] front_valid_r;
  slot_t     [FRONT-1:0] front_slot_r;
  slot_vec_t [FRONT-1:0] front_hot_r;
  logic      [FRONT-1:0] front_keep;
  logic      [FRONT-1:0] front_valid_nxt;
  slot_t     [FRONT-1:0] front_slot_nxt;
  slot_vec_t [FRONT-1:0] front_hot_nxt;
  logic      [      1:0] pop_taken;

  // Unlinks wait in one queue a lane and leave one a cycle
  localparam int unsigned UNLINK_CNT_W = $clog2(UNLINK_DEPTH + 1);

  logic      [        1:0]                   unlink_push;
  logic      [        1:0]                   unlink_push_r;
  slot_t     [        1:0]                   unlink_push_slot_r;
  logic      [        1:0]                   unlink_room;
  logic      [        1:0][UNLINK_CNT_W-1:0] unlink_count;
  logic      [        1:0]                   unlink_queue_ready;
  logic      [        1:0]                   unlink_valid;
  slot_t     [        1:0]                   unlink_slot;
  logic      [        1:0]                   unlink_pop;
  logic                                      unlink_pick_r;
  logic                                      unlink_pick;
  logic                                      unlink_any;
  logic                                      unlink_next_valid_r;
  slot_t                                     unlink_next_r;
  slot_vec_t                                 unlink_hot_r;

  // Appends wait one cycle with their slots decoded
  logic      [APPENDS-1:0]                   link_valid_r;
  slot_t     [APPENDS-1:0]                   link_slot_r;
  slot_vec_t [APPENDS-1:0]                   link_hot_r;
  node_vec_t [APPENDS-1:0]                   link_at;
  logic                                      link_any;
  node_t     [APPENDS-1:0]                   ap_prev;
  node_t     [APPENDS-1:0]                   ap_next;
  node_t                                     first_link;
  node_t                                     last_link;
  node_vec_t                                 last_hot;
  slot_vec_t                                 first_hot;

  // Victim hint: best slot of each span of slots, then of the spans
  typedef struct packed {
    logic                 valid;
    logic [KEY_W-1:0]     rank;
    slot_t                slot;
    logic [HINT_SPAN-1:0] hot;
  } bid_t;

  bid_t      [HINT_GROUPS-1:0] span_best;
  bid_t      [HINT_GROUPS-1:0] span_r;
  logic      [HINT_GROUPS-1:0] span_valid_r;
  logic                        rm_valid_r;
  slot_t                       rm_slot_r;
  logic                        hint_valid;
  slot_t                       hint_slot;
  slot_vec_t                   hint_hot;
  logic                        hint_valid_r;
  slot_t                       hint_slot_r;
  slot_vec_t                   hint_hot_r;
  logic                        hint_ok;
  node_t                       pop_node;
  slot_vec_t                   pop_hot;

  // Removal
  node_t                       head;
  logic                        pop;
  logic                        pop_keep;
  logic                        rm_valid;
  node_t                       rm_node;
  slot_vec_t                   rm_hot;
  node_t                       rm_prev;
  node_t                       rm_next;
  logic                        rm_was_head;
  logic                        rm_was_tail;
  node_vec_t                   rm_before;
  node_vec_t                   rm_after;

  // List after the removal, before the appends
  node_t                       next_kept     [NODES];
  node_vec_t                   prev_late;
  node_vec_t                   tail_kept_hot;
  slot_vec_t                   head_kept_hot;
  logic                        empty_kept;

  // Stage the next unlink in a register, one a cycle from the two queues
  assign unlink_any = |unlink_valid;
  assign unlink_pick = unlink_valid[1] && (unlink_pick_r || !unlink_valid[0]);
  assign unlink_pop = {unlink_any && unlink_pick, unlink_any && !unlink_pick};

  // Take one slot off the list a cycle: the staged unlink, else the hint or the head into a
  // free front entry
  assign head = next_r[SENTINEL];
  // Wait a cycle for a fresh hint rather than move the head, unless no front entry is left
  assign pop = !unlink_next_valid_r && !unlink_any && !front_valid_r[FRONT-1] && !empty_r
            && (hint_ok || (!front_valid_r[0] && !(|unlink_push_r)));
  assign rm_valid = unlink_next_valid_r || pop;
  assign hint_ok = hint_valid_r && |(hint_hot_r & listed_r & linked_r);
  assign pop_node = hint_ok ? {1'b0, hint_slot_r} : head;
  assign pop_hot = hint_ok ? hint_hot_r : head_hot_r;
  assign rm_node = unlink_next_valid_r ? {1'b0, unlink_next_r} : pop_node;
  assign rm_hot = ({KVC_SLOTS{unlink_next_valid_r}} & unlink_hot_r) | ({KVC_SLOTS{pop}} & pop_hot);
  assign rm_was_head = |(rm_hot & head_hot_r);
  assign rm_was_tail = |(rm_hot & tail_hot_r[KVC_SLOTS-1:0]);

  // Read the neighbours of the removed slot through its one-hot select
  always_comb begin
    rm_prev = '0;
    rm_next = '0;
    for (int s = 0; s < KVC_SLOTS; s++) begin
      rm_prev = rm_prev | ({NODE_W{rm_hot[s]}} & prev_r[s]);
      rm_next = rm_next | ({NODE_W{rm_hot[s]}} & next_r[s]);
    end
  end

  // Find the neighbours by their own links, which needs no decoder behind the read
  always_comb begin
    node_vec_t member;
    member = {1'b1, linked_r};
    for (int n = 0; n < NODES; n++) begin
      rm_before[n] = rm_valid && member[n] && next_r[n] == rm_node;
      rm_after[n]  = rm_valid && member[n] && prev_r[n] == rm_node;
    end
  end

  // Close the gap in the forward links
  always_comb begin
    for (int n = 0; n < NODES; n++) next_kept[n] = rm_before[n] ? rm_next : next_r[n];
    tail_kept_hot = rm_was_tail ? rm_before : tail_hot_r;
    head_kept_hot = rm_was_head ? rm_after[KVC_SLOTS-1:0] : head_hot_r;
    empty_kept = empty_r || (rm_was_head && rm_was_tail);
  end

  // Chain the staged appends behind the registered tail, in port order
  always_comb begin
    node_t ahead;
    node_t after;
    ahead = prev_r[SENTINEL];
    last_hot = tail_kept_hot;
    for (int k = 0; k < APPENDS; k++) begin
      link_at[k] = {1'b0, {KVC_SLOTS{link_valid_r[k]}} & link_hot_r[k]};
      ap_prev[k] = ahead;
      if (link_valid_r[k]) begin
        ahead    = {1'b0, link_slot_r[k]};
        last_hot = link_at[k];
      end
    end
    last_link = ahead;
    after = SENTINEL;
    first_hot = '0;
    for (int k = APPENDS - 1; k >= 0; k--) begin
      ap_next[k] = after;
      if (link_valid_r[k]) begin
        after     = {1'b0, link_slot_r[k]};
        first_hot = link_at[k][KVC_SLOTS-1:0];
      end
    end
    first_link = after;
  end

  assign link_any = |link_valid_r;

  // Write the links: every node takes its kept links, the old tail or an appended slot
  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      next_nxt[n] = next_kept[n];
      prev_nxt[n] = prev_r[n];
      if (link_any && tail_kept_hot[n]) next_nxt[n] = first_link;
      for (int k = 0; k < APPENDS; k++) begin
        if (link_at[k][n]) begin
          next_nxt[n] = ap_next[k];
          prev_nxt[n] = ap_prev[k];
        end
      end
    end
    if (link_any) prev_nxt[SENTINEL] = last_link;

    // Apply the removed slot's predecessor last, so the late read drives one mux a node. The
    // first staged slot takes it when the removal was the tail.
    for (int n = 0; n < NODES; n++) begin
      prev_late[n] = rm_after[n] && !(n == NODES - 1 && link_any);
    end
    prev_late[KVC_SLOTS-1:0] = prev_late[KVC_SLOTS-1:0] | ({KVC_SLOTS{rm_was_tail}} & first_hot);
    for (int n = 0; n < NODES; n++) if (prev_late[n]) prev_nxt[n] = rm_prev;
  end

  // Track both ends and membership
  always_comb begin
    tail_hot_nxt = last_hot;
    head_hot_nxt = (empty_kept && link_any) ? first_hot : head_kept_hot;
    empty_nxt = empty_kept && !link_any;
    linked_nxt = linked_r & ~rm_hot;
    for (int k = 0; k < APPENDS; k++) linked_nxt = linked_nxt | link_at[k][KVC_SLOTS-1:0];
  end

  // Queue an unlink for a hit on a listed slot; a slot appended this cycle counts as listed.
  // The append match is taken on the slot numbers alone and qualified last, because the
  // append valids come late.
  always_comb begin
    slot_vec_t listed_kept;
    listed_kept = listed_r & ~({KVC_SLOTS{pop}} & pop_hot);
    listed_nxt  = listed_kept;
    for (int k = 0; k < APPENDS; k++) begin
      if (i_append_valid[k]) listed_nxt[i_append_slot[k]] = 1'b1;
    end
    for (int i = 0; i < 2; i++) begin
      logic [APPENDS-1:0] append_hit;
      for (int k = 0; k < APPENDS; k++) append_hit[k] = i_take_hit[i][i_append_slot[k]];
      unlink_push[i] = i_take_valid[i]
                    && (|(i_take_hit[i] & listed_kept) || |(append_hit & i_append_valid));
      if (unlink_push[i]) listed_nxt[i_take_slot[i]] = 1'b0;
    end
  end

  // Register each unlink before its queue, to keep the late append valids off the queue's
  // storage. The room counts the registered unlink, and the head is not moved while one waits
  // there, because the head may be the slot to unlink.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      unlink_push_r <= '0;
    end else begin
      unlink_push_r <= unlink_push;
    end
  end

  always_ff @(posedge i_clk) unlink_push_slot_r <= i_take_slot;

  for (genvar i = 0; i < 2; i++) begin : g_unlink
    ty_fifo #(
        .DATA_W(SLOT_W),
        .DEPTH (UNLINK_DEPTH)
    ) u_unlink (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_clear),
        .i_valid(unlink_push_r[i]),
        .o_ready(unlink_queue_ready[i]),
        .i_data (unlink_push_slot_r[i]),
        .o_valid(unlink_valid[i]),
        .i_ready(unlink_pop[i]),
        .o_data (unlink_slot[i]),
        .o_count(unlink_count[i])
    );

    assign unlink_room[i] = unlink_count[i] + UNLINK_CNT_W'(unlink_push_r[i])
                          < UNLINK_CNT_W'(UNLINK_DEPTH);
  end

  assign o_unlink_room = &unlink_room;

  // Drop taken front entries, close the gaps and add the popped head
  always_comb begin
    int unsigned fill;
    for (int f = 0; f < FRONT; f++) begin
      front_keep[f] = front_valid_r[f]
                   && !(i_take_valid[0] && i_take_slot[0] == front_slot_r[f])
                   && !(i_take_valid[1] && i_take_slot[1] == front_slot_r[f]);
    end
    // Check a take of the popped slot on the one-hot hit vectors, because only a hit can pin a
    // listed slot and the slot numbers of the takes arrive late
    for (int i = 0; i < 2; i++) begin
      pop_taken[i] = hint_ok ? |(i_take_hit[i] & hint_hot_r) : |(i_take_hit[i] & head_hot_r);
    end
    pop_keep = pop && !(i_take_valid[0] && pop_taken[0]) && !(i_take_valid[1] && pop_taken[1]);
    front_valid_nxt = '0;
    front_slot_nxt = front_slot_r;
    front_hot_nxt = '0;
    fill = 0;
    for (int f = 0; f < FRONT; f++) begin
      if (front_keep[f]) begin
        front_valid_nxt[fill] = 1'b1;
        front_slot_nxt[fill]  = front_slot_r[f];
        front_hot_nxt[fill]   = front_hot_r[f];
        fill++;
      end
    end
    if (pop_keep) begin
      front_valid_nxt[fill] = 1'b1;
      front_slot_nxt[fill]  = pop_node[SLOT_W-1:0];
      front_hot_nxt[fill]   = pop_hot;
    end
  end

  // A bid beats the ones before it when higher and the ones after it when at least as high, so
  // the lowest slot wins a tie. Every pair is compared at once and the winner is selected one-hot,
  // because a tree of 8-bit compares does not fit a cycle.
  function automatic logic beats(logic [KEY_W:0] score, logic [KEY_W:0] other, logic tie);
    return score > other || (tie && score == other);
  endfunction

  // Pick the highest key in each span of listed slots
  always_comb begin
    for (int g = 0; g < HINT_GROUPS; g++) begin
      bid_t                 bids [HINT_SPAN];
      logic [      KEY_W:0] score[HINT_SPAN];
      logic [HINT_SPAN-1:0] wins;
      for (int j = 0; j < HINT_SPAN; j++) begin
        bids[j].valid = listed_r[g*HINT_SPAN+j] && linked_r[g*HINT_SPAN+j];
        bids[j].rank  = i_key[g*HINT_SPAN+j];
        bids[j].slot  = slot_t'(g * HINT_SPAN + j);
        bids[j].hot   = HINT_SPAN'(1) << j;
        score[j]      = {bids[j].valid, bids[j].rank};
      end
      for (int j = 0; j < HINT_SPAN; j++) begin
        wins[j] = 1'b1;
        for (int m = 0; m < HINT_SPAN; m++) begin
          if (m != j) wins[j] = wins[j] && beats(score[j], score[m], m > j);
        end
      end
      span_best[g] = '0;
      for (int j = 0; j < HINT_SPAN; j++) begin
        if (wins[j]) span_best[g] = span_best[g] | bids[j];
      end
    end
  end

  // Reduce the spans, dropping a winner that left the list in the cycle before
  always_comb begin
    bid_t                   bids [HINT_GROUPS];
    logic [        KEY_W:0] score[HINT_GROUPS];
    logic [HINT_GROUPS-1:0] wins;
    for (int g = 0; g < HINT_GROUPS; g++) begin
      bids[g] = span_r[g];
      bids[g].valid = span_valid_r[g] && !(rm_valid_r && rm_slot_r == span_r[g].slot);
      score[g] = {bids[g].valid, bids[g].rank};
    end
    for (int g = 0; g < HINT_GROUPS; g++) begin
      wins[g] = bids[g].valid;
      for (int m = 0; m < HINT_GROUPS; m++) begin
        if (m != g) wins[g] = wins[g] && beats(score[g], score[m], m > g);
      end
    end
    hint_valid = |wins;
    hint_slot  = '0;
    hint_hot   = '0;
    for (int g = 0; g < HINT_GROUPS; g++) begin
      if (wins[g]) begin
        hint_slot = hint_slot | bids[g].slot;
        hint_hot[g*HINT_SPAN+:HINT_SPAN] = bids[g].hot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      span_valid_r <= '0;
      hint_valid_r <= 1'b0;
      rm_valid_r   <= 1'b0;
    end else begin
      rm_valid_r <= rm_valid;
      for (int g = 0; g < HINT_GROUPS; g++) span_valid_r[g] <= span_best[g].valid;
      hint_valid_r <= hint_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    span_r      <= span_best;
    rm_slot_r   <= rm_node[SLOT_W-1:0];
    hint_slot_r <= hint_slot;
    hint_hot_r  <= hint_hot;
  end

  // Pointers and membership; a clear links every slot in slot order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int n = 0; n < NODES; n++) begin
        next_r[n] <= node_t'((n + 1) % NODES);
        prev_r[n] <= node_t'((n + NODES - 1) % NODES);
      end
      linked_r            <= '1;
      head_hot_r          <= slot_vec_t'(1);
      tail_hot_r          <= node_vec_t'(1) << (KVC_SLOTS - 1);
      empty_r             <= 1'b0;
      link_valid_r        <= '0;
      listed_r            <= '1;
      front_valid_r       <= '0;
      front_hot_r         <= '0;
      unlink_pick_r       <= 1'b0;
      unlink_next_valid_r <= 1'b0;
    end else begin
      next_r              <= next_nxt;
      prev_r              <= prev_nxt;
      linked_r            <= linked_nxt;
      head_hot_r          <= head_hot_nxt;
      tail_hot_r          <= tail_hot_nxt;
      empty_r             <= empty_nxt;
      link_valid_r        <= i_append_valid;
      listed_r            <= listed_nxt;
      front_valid_r       <= front_valid_nxt;
      front_hot_r         <= front_hot_nxt;
      unlink_next_valid_r <= unlink_any;
      if (unlink_any) unlink_pick_r <= !unlink_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    front_slot_r  <= front_slot_nxt;
    unlink_next_r <= unlink_slot[unlink_pick];
    unlink_hot_r  <= slot_vec_t'(1) << unlink_slot[unlink_pick];
    link_slot_r   <= i_append_slot;
    for (int k = 0; k < APPENDS; k++) link_hot_r[k] <= slot_vec_t'(1) << i_append_slot[k];
  end

  assign o_front_valid = front_valid_r;
  assign o_front_slot  = front_slot_r;
  assign o_front_hot   = front_hot_r;

  // Slots free for allocation, for checks against the pin counts
  always_comb begin
    o_free = listed_r;
    for (int f = 0; f < FRONT; f++) if (front_valid_r[f]) o_free[front_slot_r[f]] = 1'b1;
  end

`ifndef SYNTHESIS
  // Slots on their way into the list
  slot_vec_t staged;

  always_comb begin
    staged = '0;
    for (int k = 0; k < APPENDS; k++) staged = staged | link_at[k][KVC_SLOTS-1:0];
  end

  a_listed_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (listed_r & ~(linked_r | staged)) == '0);
  a_unlink_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    unlink_next_valid_r |-> linked_r[unlink_next_r] && !listed_r[unlink_next_r]
      && unlink_hot_r == slot_vec_t'(1) << unlink_next_r);
  for (genvar i = 0; i < 2; i++) begin : g_take_check
    a_unlink_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      unlink_push[i] |-> unlink_room[i]);
    a_unlink_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      unlink_push_r[i] |-> unlink_queue_ready[i]);
    a_take_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_take_valid[i] && i_take_hit[i] != '0 |-> i_take_hit[i] == slot_vec_t'(1) << i_take_slot[i]);
  end
  for (genvar k = 0; k < APPENDS; k++) begin : g_append_check
    a_append_outside :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_append_valid[k] |-> !linked_r[i_append_slot[k]] && !staged[i_append_slot[k]]
        && !(front_valid_r[0] && front_slot_r[0] == i_append_slot[k])
        && !(front_valid_r[1] && front_slot_r[1] == i_append_slot[k]));
    a_link_decoded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_valid_r[k] |-> link_hot_r[k] == slot_vec_t'(1) << link_slot_r[k]);
  end
  for (genvar k = 1; k < APPENDS; k++) begin : g_append_distinct
    for (genvar m = 0; m < k; m++) begin : g_pair
      a_append_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        i_append_valid[k] && i_append_valid[m] |-> i_append_slot[k] != i_append_slot[m]);
    end
  end
  a_take_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    &i_take_valid |-> i_take_slot[0] != i_take_slot[1]);
  a_hint_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    hint_valid_r |-> hint_hot_r == slot_vec_t'(1) << hint_slot_r);
  a_pop_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    pop |-> |(pop_hot & listed_r & linked_r));
  a_front_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) front_valid_r[1] |-> front_valid_r[0]);
  for (genvar f = 0; f < FRONT; f++) begin : g_front_hot_check
    a_front_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      front_hot_r[f] == (front_valid_r[f] ? slot_vec_t'(1) << front_slot_r[f] : '0));
  end
  a_front_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &front_valid_r |-> front_slot_r[0] != front_slot_r[1]);
  for (genvar f = 0; f < FRONT; f++) begin : g_front_check
    a_front_unlisted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      front_valid_r[f] |-> !linked_r[front_slot_r[f]] && !staged[front_slot_r[f]]);
  end
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    empty_r == (linked_r == '0) && (empty_r == (head == SENTINEL))
      && (empty_r == (prev_r[SENTINEL] == SENTINEL)));
  a_head_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_hot_r == (empty_r ? '0 : slot_vec_t'(1) << head[SLOT_W-1:0]));
  a_tail_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tail_hot_r == node_vec_t'(1) << prev_r[SENTINEL]);
  a_head_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !empty_r |-> linked_r[head[SLOT_W-1:0]]);
  for (genvar n = 0; n < KVC_SLOTS; n++) begin : g_link_check
    a_links :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      linked_r[n] |-> next_r[prev_r[n]] == node_t'(n) && prev_r[next_r[n]] == node_t'(n));
  end
`endif

endmodule
