// Release-order list of unpinned slots

module ty_kvc_lru
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic [1:0]             i_remove_valid,
    input logic [1:0][SLOT_W-1:0] i_remove_slot,
    input logic [2:0]             i_append_valid,
    input logic [2:0][SLOT_W-1:0] i_append_slot,

    output logic [1:0][SLOT_W-1:0] o_head,
    output logic [LIST_COUNT_W-1:0] o_count
);

  // Node KVC_SLOTS is the sentinel, so the list is circular and has no end cases
  localparam int unsigned NODES = KVC_SLOTS + 1;
  localparam logic [NODE_W-1:0] SENTINEL = NODE_W'(KVC_SLOTS);

  typedef logic [NODE_W-1:0] node_t;

  node_t                    next_r    [NODES];
  node_t                    prev_r    [NODES];
  node_t                    next_nxt  [NODES];
  node_t                    prev_nxt  [NODES];
  logic  [LIST_COUNT_W-1:0] count_r;
  logic  [LIST_COUNT_W-1:0] count_nxt;
  node_t                    head0;
  /* verilator lint_off UNUSEDSIGNAL */
  // The sentinel bit of the second head is never needed, because a miss waits for two members
  node_t                    head1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Unlink, then append at the tail, in port order
  always_comb begin
    node_t pred;
    node_t succ;
    node_t tail;
    pred      = SENTINEL;
    succ      = SENTINEL;
    tail      = SENTINEL;
    next_nxt  = next_r;
    prev_nxt  = prev_r;
    count_nxt = count_r;

    for (int i = 0; i < 2; i++) begin
      if (i_remove_valid[i]) begin
        pred           = prev_nxt[{1'b0, i_remove_slot[i]}];
        succ           = next_nxt[{1'b0, i_remove_slot[i]}];
        next_nxt[pred] = succ;
        prev_nxt[succ] = pred;
        count_nxt      = count_nxt - 1'b1;
      end
    end

    for (int i = 0; i < 3; i++) begin
      if (i_append_valid[i]) begin
        tail                               = prev_nxt[SENTINEL];
        next_nxt[tail]                     = {1'b0, i_append_slot[i]};
        prev_nxt[{1'b0, i_append_slot[i]}] = tail;
        next_nxt[{1'b0, i_append_slot[i]}] = SENTINEL;
        prev_nxt[SENTINEL]                 = {1'b0, i_append_slot[i]};
        count_nxt                          = count_nxt + 1'b1;
      end
    end
  end

  // Pointers; a clear links every slot in slot order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int n = 0; n < NODES; n++) begin
        next_r[n] <= node_t'((n + 1) % NODES);
        prev_r[n] <= node_t'((n + NODES - 1) % NODES);
      end
      count_r <= LIST_COUNT_W'(KVC_SLOTS);
    end else begin
      next_r  <= next_nxt;
      prev_r  <= prev_nxt;
      count_r <= count_nxt;
    end
  end

  assign head0     = next_r[SENTINEL];
  assign head1     = next_r[head0];
  assign o_head[0] = head0[SLOT_W-1:0];
  assign o_head[1] = head1[SLOT_W-1:0];
  assign o_count   = count_r;

`ifndef SYNTHESIS
  // Shadow membership for the checks below
  logic [KVC_SLOTS-1:0] member_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      member_r <= '1;
    end else begin
      for (int i = 0; i < 2; i++) if (i_remove_valid[i]) member_r[i_remove_slot[i]] <= 1'b0;
      for (int i = 0; i < 3; i++) if (i_append_valid[i]) member_r[i_append_slot[i]] <= 1'b1;
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_remove_check
    a_remove_member :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_remove_valid[i] |-> member_r[i_remove_slot[i]]);
  end
  for (genvar i = 0; i < 3; i++) begin : g_append_check
    a_append_outside :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_append_valid[i] |-> !member_r[i_append_slot[i]]);
  end
  a_remove_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    &i_remove_valid |-> i_remove_slot[0] != i_remove_slot[1]);
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == LIST_COUNT_W'($countones(
      member_r
  )));
  a_head_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r != '0 |-> head0 != SENTINEL && member_r[head0[SLOT_W-1:0]]);
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r == '0 |-> head0 == SENTINEL && prev_r[SENTINEL] == SENTINEL);
  for (genvar n = 0; n < KVC_SLOTS; n++) begin : g_link_check
    a_links :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      member_r[n] |-> next_r[prev_r[n]] == node_t'(n) && prev_r[next_r[n]] == node_t'(n));
  end
`endif

endmodule
