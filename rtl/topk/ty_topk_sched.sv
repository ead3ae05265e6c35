// Top-k operation scheduler

module ty_topk_sched
  import ty_pta_pkg::*;
  import ty_topk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic      i_out_valid,
    input tok_meta_t i_out_meta,
    input logic      i_pre_valid,
    input tag_t      i_pre_tag,

    input  logic      i_sort_valid,
    input  blk_meta_t i_sort_meta,
    output logic      o_sort_adv,

    input logic    i_head_valid,
    input weight_t i_head_blocks,
    input logic    i_out_free,

    output logic [QUEUE_CNT_W-1:0] o_queue_count,
    output logic [            1:0] o_queue_pop,
    output logic                   o_queue_push,

    output logic                      o_op_a_out,
    output logic                      o_op_a_queue,
    output logic                      o_op_a_none,
    output logic                      o_next_b_queue,
    output logic      [LIST_REGS-1:0] o_next_partner,
    output logic                      o_op_valid,
    output tok_meta_t                 o_op_meta,

    output logic [LIST_REGS-1:0] o_list_load,
    output logic                 o_emit,
    output logic [LIST_REGS-1:0] o_emit_list
);

  // Decision
  decision_t                   decision_r;
  decision_t                   decision_nxt;

  // Block queue
  logic      [QUEUE_CNT_W-1:0] queue_count_r;
  logic      [QUEUE_CNT_W-1:0] queue_count_nxt;
  logic      [QUEUE_CNT_W-1:0] queue_kept;
  tag_t      [QUEUE_DEPTH-1:0] queue_tag_r;
  tag_t      [QUEUE_DEPTH-1:0] queue_tag_nxt;
  logic      [QUEUE_DEPTH-1:0] queue_last_r;
  logic      [QUEUE_DEPTH-1:0] queue_last_nxt;
  logic      [            1:0] pop;
  logic                        push;

  // List registers
  logic      [  LIST_REGS-1:0] list_valid_r;
  logic      [  LIST_REGS-1:0] list_valid_nxt;
  tag_t      [  LIST_REGS-1:0] list_tag_r;
  tag_t      [  LIST_REGS-1:0] list_tag_nxt;
  weight_t   [  LIST_REGS-1:0] list_weight_r;
  logic      [  LIST_REGS-1:0] list_complete;
  logic      [  LIST_REGS-1:0] merge_free;

  // Head query and tokens
  tag_t                        head_tag_r;
  tag_t                        head_tag_nxt;
  logic      [TOKEN_CNT_W-1:0] tokens_r;
  logic      [TOKEN_CNT_W-1:0] tokens_nxt;
  logic                        out_complete;
  logic                        emit_out;
  logic      [  LIST_REGS-1:0] emit_list;
  logic                        emit;
  logic                        park;
  logic                        op_pair;
  logic                        op_merge;

  assign op_pair = (decision_r.kind == OP_PAIR);
  assign op_merge = (decision_r.kind == OP_MERGE);

  // Pop what this cycle's pair takes and append the sorted block if there is room
  assign pop = op_pair ? (decision_r.single ? 2'd1 : 2'd2) : 2'd0;
  assign queue_kept = queue_count_r - QUEUE_CNT_W'(pop);
  assign push = i_sort_valid && (queue_kept < QUEUE_CNT_W'(QUEUE_DEPTH));
  assign o_sort_adv = !i_sort_valid || (queue_kept < QUEUE_CNT_W'(QUEUE_DEPTH));
  assign queue_count_nxt = queue_kept + QUEUE_CNT_W'(push);

  always_comb begin
    queue_tag_nxt  = queue_tag_r;
    queue_last_nxt = queue_last_r;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if ((pop == 2'd1) && (entry + 1 < QUEUE_DEPTH)) begin
        queue_tag_nxt[entry]  = queue_tag_r[entry+1];
        queue_last_nxt[entry] = queue_last_r[entry+1];
      end else if ((pop == 2'd2) && (entry + 2 < QUEUE_DEPTH)) begin
        queue_tag_nxt[entry]  = queue_tag_r[entry+2];
        queue_last_nxt[entry] = queue_last_r[entry+2];
      end
      if (push && (QUEUE_CNT_W'(entry) == queue_kept)) begin
        queue_tag_nxt[entry]  = i_sort_meta.tag;
        queue_last_nxt[entry] = i_sort_meta.last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_nxt;
    end
  end

  // Tags and last flags, not reset
  always_ff @(posedge i_clk) begin
    queue_tag_r  <= queue_tag_nxt;
    queue_last_r <= queue_last_nxt;
  end

  // Emit the head query's complete result from the network or from its list register
  assign out_complete = i_out_valid && (i_out_meta.tag == head_tag_r) && i_head_valid
      && (i_out_meta.weight == i_head_blocks);
  assign emit_out = out_complete && i_out_free;

  for (genvar reg_idx = 0; reg_idx < LIST_REGS; reg_idx++) begin : g_complete
    assign list_complete[reg_idx] = list_valid_r[reg_idx] && (list_tag_r[reg_idx] == head_tag_r)
        && i_head_valid && (list_weight_r[reg_idx] == i_head_blocks);
  end

  assign emit_list      = (i_out_free && !emit_out) ? list_complete : '0;
  assign emit           = emit_out || (emit_list != '0);

  // Park the leaving token where the decision put it, unless it is emitted
  assign park           = decision_r.park && !emit_out;
  assign o_list_load    = park ? decision_r.park_sel : '0;
  assign merge_free     = op_merge ? decision_r.partner : '0;

  assign list_valid_nxt = (list_valid_r & ~merge_free & ~emit_list) | o_list_load;
  always_comb begin
    list_tag_nxt = list_tag_r;
    for (int reg_idx = 0; reg_idx < LIST_REGS; reg_idx++) begin
      if (o_list_load[reg_idx]) list_tag_nxt[reg_idx] = i_out_meta.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      list_valid_r <= '0;
    end else begin
      list_valid_r <= list_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    list_tag_r <= list_tag_nxt;
    for (int reg_idx = 0; reg_idx < LIST_REGS; reg_idx++) begin
      if (o_list_load[reg_idx]) list_weight_r[reg_idx] <= i_out_meta.weight;
    end
  end

  // Head tag and token count
  assign head_tag_nxt = head_tag_r + TAG_W'(emit);
  assign tokens_nxt   = tokens_r + TOKEN_CNT_W'(op_pair) - TOKEN_CNT_W'(op_merge) - TOKEN_CNT_W'(emit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_tag_r <= '0;
      tokens_r   <= '0;
    end else begin
      head_tag_r <= head_tag_nxt;
      tokens_r   <= tokens_nxt;
    end
  end

  // Decide the next cycle from the state this cycle leaves and the token one stage from the end
  always_comb begin
    logic [LIST_REGS-1:0] partner;
    logic [LIST_REGS-1:0] free;
    logic                 one_free;
    logic                 two_free;
    logic                 can_park;
    logic                 merge;
    logic                 recirc;
    logic                 pair_ready;

    free     = ~list_valid_nxt;
    one_free = (free != '0);
    two_free = (free & (free - 1'b1)) != '0;
    for (int reg_idx = 0; reg_idx < LIST_REGS; reg_idx++) begin
      partner[reg_idx] = list_valid_nxt[reg_idx] && (list_tag_nxt[reg_idx] == i_pre_tag);
    end

    // A younger query leaves one register free for the head query
    merge = i_pre_valid && (partner != '0);
    can_park = two_free || (one_free && (i_pre_tag == head_tag_nxt));
    recirc = i_pre_valid && !merge && !can_park;
    pair_ready       = (queue_count_nxt >= QUEUE_CNT_W'(2)) || ((queue_count_nxt != '0) && queue_last_nxt[0]);

    decision_nxt.single = queue_last_nxt[0];
    decision_nxt.partner = merge ? partner : '0;
    decision_nxt.park = i_pre_valid && !merge && can_park;
    decision_nxt.park_sel = free & ~(free - 1'b1);
    decision_nxt.a_out = merge || recirc;
    decision_nxt.a_queue = !merge && !recirc && pair_ready && (tokens_nxt < TOKEN_CNT_W'(TOKEN_LIMIT));
    decision_nxt.b_queue = decision_nxt.a_queue && !queue_last_nxt[0];
    decision_nxt.a_none = !decision_nxt.a_out && !decision_nxt.a_queue;
    if (merge) begin
      decision_nxt.kind = OP_MERGE;
    end else if (recirc) begin
      decision_nxt.kind = OP_RECIRC;
    end else if (decision_nxt.a_queue) begin
      decision_nxt.kind = OP_PAIR;
    end else begin
      decision_nxt.kind = OP_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      decision_r <= DECISION_IDLE;
    end else begin
      decision_r <= decision_nxt;
    end
  end

  // Sideband of this cycle's operation
  always_comb begin
    o_op_meta = i_out_meta;
    unique case (decision_r.kind)
      OP_PAIR: begin
        o_op_meta.tag    = queue_tag_r[0];
        o_op_meta.weight = decision_r.single ? TOKEN_WEIGHT_W'(1'b1) : TOKEN_WEIGHT_W'(2'd2);
      end
      OP_MERGE: begin
        for (int reg_idx = 0; reg_idx < LIST_REGS; reg_idx++) begin
          if (decision_r.partner[reg_idx])
            o_op_meta.weight = i_out_meta.weight + list_weight_r[reg_idx];
        end
      end
      default: ;
    endcase
  end

  assign o_op_valid     = (decision_r.kind != OP_NONE);
  assign o_op_a_out     = decision_r.a_out;
  assign o_op_a_queue   = decision_r.a_queue;
  assign o_op_a_none    = decision_r.a_none;
  assign o_next_b_queue = decision_nxt.b_queue;
  assign o_next_partner = decision_nxt.partner;
  assign o_queue_count  = queue_count_r;
  assign o_queue_pop    = pop;
  assign o_queue_push   = push;
  assign o_emit         = emit;
  assign o_emit_list    = emit_list;

`ifndef SYNTHESIS
  logic [LIST_REGS-1:0] now_partner;
  logic [LIST_REGS-1:0] now_free;

  for (genvar reg_idx = 0; reg_idx < LIST_REGS; reg_idx++) begin : g_now
    assign now_partner[reg_idx] = list_valid_r[reg_idx] && (list_tag_r[reg_idx] == i_out_meta.tag);
  end
  assign now_free = ~list_valid_r;

  logic shared_tag;
  always_comb begin
    shared_tag = 1'b0;
    for (int first = 0; first < LIST_REGS; first++) begin
      for (int second = first + 1; second < LIST_REGS; second++) begin
        shared_tag |= list_valid_r[first] && list_valid_r[second] && (list_tag_r[first] == list_tag_r[second]);
      end
    end
  end

  a_decision_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (op_merge == (i_out_valid && now_partner != '0)) && (!op_merge || decision_r.partner == now_partner));
  a_token_handled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_out_valid |-> decision_r.park || op_merge || (decision_r.kind == OP_RECIRC));
  a_no_token_no_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !i_out_valid |-> !decision_r.park && (decision_r.kind inside {OP_NONE, OP_PAIR}));
  a_park_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) decision_r.park |-> $onehot(
      decision_r.park_sel
  ) && ((decision_r.park_sel & now_free) != '0));
  a_head_never_recirculates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_out_valid && (i_out_meta.tag == head_tag_r) |-> decision_r.kind != OP_RECIRC);
  a_complete_parks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) out_complete |-> decision_r.park);
  a_one_register_per_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !shared_tag);
  a_pair_blocks_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    op_pair |-> (queue_count_r >= QUEUE_CNT_W'(pop)) && (decision_r.single == queue_last_r[0]));
  a_pair_same_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    op_pair && !decision_r.single |-> (queue_tag_r[0] == queue_tag_r[1]) && !queue_last_r[0]);
  a_selects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (decision_r.a_out == (decision_r.kind inside {OP_MERGE, OP_RECIRC})) && (decision_r.a_queue == op_pair)
    && (decision_r.a_none == (decision_r.kind == OP_NONE))
    && (decision_r.b_queue == (op_pair && !decision_r.single)));
  a_queue_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) queue_count_r <= QUEUE_CNT_W'(QUEUE_DEPTH));
  a_token_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) tokens_r <= TOKEN_CNT_W'(TOKEN_LIMIT));
  a_emit_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(emit_list));
  a_weight_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_op_valid |-> 32'(o_op_meta.weight) <= MAX_BLOCKS);
`endif

endmodule
