// Top-k selector

module ty_topk
  import ty_pta_pkg::*;
  import ty_topk_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_flush,
    // The selector reads only the k code of the job configuration
    // verilator lint_off UNUSEDSIGNAL
    input job_cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL

    input  logic      i_dist_valid,
    output logic      o_dist_ready,
    input  dist_blk_t i_dist,

    output logic o_sel_valid,
    input  logic i_sel_ready,
    output sel_t o_sel,

    output logic      o_meta_valid,
    input  logic      i_meta_ready,
    output rec_meta_t o_meta
);

  localparam int unsigned DIST_BLK_W = $bits(dist_blk_t);
  localparam int unsigned INFO_CNT_W = $clog2(QUERY_SLOTS + 1);

  // Job shape
  logic                                           k32;
  logic        [    SEL_CNT_W:0]                  k_count;

  // Schedule
  logic        [    PHASE_W-1:0]                  phase_r;
  logic                                           pair_phase;
  logic                                           list_phase;

  // Input
  logic                                           in_ready;
  logic                                           in_valid;
  dist_blk_t                                      in_blk;
  logic                                           accept;
  logic                                           take;
  logic        [QUERY_CNT_W-1:0]                  inflight_r;
  logic        [QUERY_CNT_W-1:0]                  inflight_nxt;
  logic                                           room_r;
  tag_t                                           in_tag_r;
  logic        [BLOCK_CNT_W-1:0]                  blk_found;
  logic        [ CAND_CNT_W-1:0]                  found_sum;
  logic                                           capped_sum;
  logic        [ CAND_CNT_W-1:0]                  found_acc_r;
  logic                                           capped_acc_r;

  // Query information, in order
  logic                                           info_push;
  query_info_t                                    info_in;
  logic                                           info_ready;
  logic                                           info_valid;
  query_info_t                                    info;
  logic        [ INFO_CNT_W-1:0]                  info_count;

  // Block sorter and pair builder
  logic                                           sort_adv;
  logic                                           sort_valid;
  block_t                                         sort_ent;
  blk_meta_t                                      sort_meta;
  logic                                           sort_to_low;
  logic                                           sort_completes;
  logic                                           pair_issue;
  logic                                           list_issue;
  logic                                           blocks_issue;
  logic                                           low_valid_r;
  block_t                                         low_r;
  tag_t                                           low_tag_r;
  pair_seq_t                                      issue_seq_r;

  // Merge network
  logic                                           net_valid;
  list_t                                          net_a;
  list_t                                          net_b;
  tok_meta_t                                      net_meta;
  logic                                           out_tok_valid;
  list_t                                          out_tok_ent;
  tok_meta_t                                      out_tok_meta;

  // Pair slot
  pair_op_e                                       pair_op;
  logic                                           out_pair;
  logic                                           out_fold_final;
  logic                                           out_fold_part;
  logic                                           hold_load;
  logic                                           fold_return;
  logic                                           fold_meet;
  logic                                           emit_fold;
  logic                                           fold_issue;

  // Pair waiting for its list slot
  logic                                           hold_valid_r;
  list_t                                          hold_r;
  tag_t                                           hold_tag_r;
  pair_seq_t                                      hold_seq_r;
  logic                                           hold_pop;

  // List slot and fold registers
  list_op_e                                       list_op;
  logic                                           emit_list;
  logic                                           emit;
  logic                                           fold1_load;
  logic                                           fold2_load;
  logic                                           fold1_valid_r;
  list_t                                          fold1_r;
  tag_t                                           fold1_tag_r;
  logic                                           fold2_valid_r;
  list_t                                          fold2_r;
  logic                                           fold_part_r;
  logic                                           fold_final;
  tag_t                                           head_tag_r;
  tag_t                                           head_tag_nxt;
  logic        [QUERY_SLOTS-1:0]                  sealed_r;
  logic        [QUERY_SLOTS-1:0]                  sealed_nxt;
  logic        [QUERY_SLOTS-1:0][ PAIR_SEQ_W-1:0] pending_r;
  logic        [QUERY_SLOTS-1:0][ PAIR_SEQ_W-1:0] pending_nxt;
  logic        [QUERY_SLOTS-1:0][TOKEN_CNT_W-1:0] tokens_r;
  logic        [QUERY_SLOTS-1:0][TOKEN_CNT_W-1:0] tokens_nxt;
  logic                                           head_closed_r;
  logic        [TOKEN_CNT_W-1:0]                  head_tokens_r;
  logic                                           out_free;

  // Outputs
  logic                                           sel_valid_r;
  sel_t                                           sel_r;
  logic                                           meta_valid_r;
  rec_meta_t                                      meta_r;
  sel_t                                           sel_nxt;
  rec_meta_t                                      meta_nxt;

  // Register the k code, because it selects operands across the whole network input
  always_ff @(posedge i_clk) begin
    k32     <= (i_cfg.k_log2_div8 == K_CODE_32);
    k_count <= (SEL_CNT_W + 1)'(k_of(i_cfg.k_log2_div8));
  end

  // Step through three pair and three list slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= (phase_r == PHASE_W'(PHASES - 1)) ? '0 : phase_r + 1'b1;
    end
  end

  assign pair_phase = !phase_r[0];
  assign list_phase = phase_r[0];

  // Input slice
  ty_skid #(
      .DATA_W(DIST_BLK_W)
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(accept),
      .o_ready(in_ready),
      .i_data (i_dist),
      .o_valid(in_valid),
      .i_ready(sort_adv),
      .o_data (in_blk)
  );

  assign o_dist_ready = in_ready && room_r && i_rst_n;
  assign accept       = i_dist_valid && o_dist_ready;
  assign take         = in_valid && sort_adv;

  // Count the queries held, so that tags never alias
  always_comb begin
    inflight_nxt = inflight_r;
    if (accept && i_dist.first) inflight_nxt = inflight_nxt + 1'b1;
    if (emit) inflight_nxt = inflight_nxt - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      inflight_r <= '0;
      room_r     <= 1'b0;
    end else begin
      inflight_r <= inflight_nxt;
      room_r     <= (inflight_nxt < QUERY_CNT_W'(QUERY_SLOTS));
    end
  end

  // Count valid keys of the block
  always_comb begin
    blk_found = '0;
    for (int lane = 0; lane < BLOCK_W; lane++) begin
      blk_found = blk_found + BLOCK_CNT_W'(in_blk.ent[lane].key != KEY_INVALID);
    end
    found_sum  = (in_blk.first ? '0 : found_acc_r) + CAND_CNT_W'(blk_found);
    capped_sum = in_blk.capped || (!in_blk.first && capped_acc_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_tag_r     <= '0;
      found_acc_r  <= '0;
      capped_acc_r <= 1'b0;
    end else if (take) begin
      found_acc_r  <= found_sum;
      capped_acc_r <= capped_sum;
      if (in_blk.last) in_tag_r <= in_tag_r + 1'b1;
    end
  end

  assign info_push      = take && in_blk.last;
  assign info_in.qidx   = in_blk.qidx;
  assign info_in.found  = found_sum;
  assign info_in.capped = capped_sum;

  ty_fifo #(
      .DATA_W($bits(query_info_t)),
      .DEPTH (QUERY_SLOTS)
  ) u_info (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(info_push),
      .o_ready(info_ready),
      .i_data (info_in),
      .o_valid(info_valid),
      .i_ready(emit),
      .o_data (info),
      .o_count(info_count)
  );

  // Block sorter
  ty_topk_sort16 #(
      .META_W($bits(blk_meta_t))
  ) u_sort (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (i_flush),
      .i_advance(sort_adv),
      .i_valid  (in_valid),
      .i_ent    (in_blk.ent),
      .i_meta   ({in_tag_r, in_blk.last}),
      .o_valid  (sort_valid),
      .o_ent    (sort_ent),
      .o_meta   (sort_meta)
  );

  // Pair blocks: the first waits in the low register, the second or a lone last block issues
  assign sort_to_low    = sort_valid && !low_valid_r && !sort_meta.last;
  assign sort_completes = sort_valid && (low_valid_r || sort_meta.last);
  assign blocks_issue   = pair_issue || list_issue;
  assign sort_adv       = !sort_valid || sort_to_low || blocks_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      low_valid_r <= 1'b0;
    end else if (sort_to_low) begin
      low_valid_r <= 1'b1;
    end else if (blocks_issue) begin
      low_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sort_to_low) begin
      low_r     <= sort_ent;
      low_tag_r <= sort_meta.tag;
    end
  end

  assign out_free = !sel_valid_r && !meta_valid_r;

  // Decide the pair slot
  always_comb begin
    logic slot_open;

    out_pair       = out_tok_valid && (out_tok_meta.kind == TOK_PAIR);
    out_fold_final = out_tok_valid && (out_tok_meta.kind == TOK_FOLD) && out_tok_meta.last;
    out_fold_part  = out_tok_valid && (out_tok_meta.kind == TOK_FOLD) && !out_tok_meta.last;
    hold_load      = pair_phase && out_pair && !hold_valid_r && (out_tok_meta.seq == hold_seq_r);
    fold_return    = pair_phase && out_fold_part && !fold1_valid_r;
    fold_meet      = pair_phase && out_fold_part && fold1_valid_r;
    emit_fold      = pair_phase && out_fold_final && out_free;
    slot_open      = pair_phase && !(out_tok_valid && !hold_load && !fold_return && !emit_fold);
    fold_issue     = slot_open && fold2_valid_r;
    pair_issue     = slot_open && !fold2_valid_r && sort_completes;

    if (fold_meet) begin
      pair_op = POP_MEET;
    end else if (pair_phase && !slot_open) begin
      pair_op = POP_RECIRC;
    end else if (fold_issue) begin
      pair_op = POP_FOLD;
    end else if (pair_issue) begin
      pair_op = POP_BLOCKS;
    end else begin
      pair_op = POP_NONE;
    end
  end

  // Sequence pairs so that they reach the hold register in issue order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      issue_seq_r <= '0;
      hold_seq_r  <= '0;
    end else begin
      if (pair_issue) issue_seq_r <= issue_seq_r + 1'b1;
      if (hold_load) hold_seq_r <= hold_seq_r + 1'b1;
    end
  end

  // Decide the list slot
  always_comb begin
    logic running;
    logic hold_match;
    logic head_done;
    logic vacate;

    list_op    = LOP_NONE;
    emit_list  = 1'b0;
    fold1_load = 1'b0;
    fold2_load = 1'b0;
    vacate     = 1'b0;

    running    = out_tok_valid && (out_tok_meta.kind == TOK_LIST);
    hold_match = hold_valid_r && (hold_tag_r == out_tok_meta.tag);
    head_done  = running && (out_tok_meta.tag == head_tag_r) && head_closed_r;
    list_issue = 1'b0;

    if (list_phase) begin
      if (running && hold_match) begin
        list_op = LOP_MERGE_PAIR;
      end else if (head_done && fold_part_r) begin
        // The third list parks to meet the fold when it returns. The network is one slot round
        // deep, so the fold is never back first (a_third_list_first).
        fold1_load = 1'b1;
        vacate     = 1'b1;
      end else if (head_done) begin
        // Park two lists for a fold in a pair slot
        if (head_tokens_r == TOKEN_CNT_W'(1)) begin
          emit_list = out_free;
          vacate    = out_free;
          if (!out_free) list_op = LOP_RECIRC;
        end else if (!fold1_valid_r) begin
          fold1_load = 1'b1;
          vacate     = 1'b1;
        end else if (!fold2_valid_r) begin
          fold2_load = 1'b1;
          vacate     = 1'b1;
        end else begin
          list_op = LOP_RECIRC;
        end
      end else if (running) begin
        list_op = LOP_RECIRC;
      end else begin
        vacate = 1'b1;
      end
      // An empty slot takes the waiting pair, or else starts a list from two sorted blocks. The
      // blocks go only when no pair is on the way, so that no list overtakes an older pair.
      if (vacate && hold_valid_r) begin
        list_op = LOP_NEW;
      end else if (vacate && sort_completes && (issue_seq_r == hold_seq_r)) begin
        list_op    = LOP_BLOCKS;
        list_issue = 1'b1;
      end
    end
  end

  assign hold_pop = (list_op == LOP_NEW) || (list_op == LOP_MERGE_PAIR);
  assign emit     = emit_list || emit_fold;

  // Network operands
  always_comb begin
    list_t list_a;
    list_t list_b;

    net_valid = 1'b0;
    net_a     = {MERGE_W{ENT_NONE}};
    net_b     = {MERGE_W{ENT_NONE}};
    net_meta  = '{kind: TOK_NONE, tag: '0, last: 1'b0, seq: '0};

    list_a    = {MERGE_W{ENT_NONE}};
    list_b    = {MERGE_W{ENT_NONE}};
    unique case (list_op)
      LOP_NEW: begin
        list_b = hold_r;
      end
      LOP_MERGE_PAIR: begin
        list_a = out_tok_ent;
        list_b = hold_r;
      end
      LOP_RECIRC: begin
        list_a = out_tok_ent;
      end
      LOP_BLOCKS: begin
        list_a[BLOCK_W-1:0] = low_valid_r ? low_r : sort_ent;
        if (low_valid_r) list_b[BLOCK_W-1:0] = sort_ent;
      end
      default: ;
    endcase
    if (fold_issue) begin
      list_a = fold1_r;
      list_b = fold2_r;
    end else if (fold_meet) begin
      list_a = out_tok_ent;
      list_b = fold1_r;
    end

    // Short lists keep only the lower half of each operand
    if (!k32) begin
      for (int lane = LIST_KEEP_SHORT; lane < MERGE_W; lane++) begin
        list_a[lane] = ENT_NONE;
        list_b[lane] = ENT_NONE;
      end
    end

    unique case (pair_op)
      POP_BLOCKS: begin
        net_valid = 1'b1;
        net_a[BLOCK_W-1:0] = low_valid_r ? low_r : sort_ent;
        if (low_valid_r) net_b[BLOCK_W-1:0] = sort_ent;
        net_meta = '{
            kind: TOK_PAIR,
            tag: sort_meta.tag,
            last: sort_meta.last,
            seq: issue_seq_r
        };
      end
      POP_FOLD: begin
        net_valid = 1'b1;
        net_a     = list_a;
        net_b     = list_b;
        net_meta  = '{kind: TOK_FOLD, tag: head_tag_r, last: fold_final, seq: '0};
      end
      POP_RECIRC: begin
        net_valid = 1'b1;
        net_a     = out_tok_ent;
        net_meta  = out_tok_meta;
      end
      POP_MEET: begin
        net_valid = 1'b1;
        net_a     = list_a;
        net_b     = list_b;
        net_meta  = '{kind: TOK_FOLD, tag: head_tag_r, last: 1'b1, seq: '0};
      end
      default: begin
        if (list_op != LOP_NONE) begin
          net_valid     = 1'b1;
          net_a         = list_a;
          net_b         = list_b;
          net_meta.kind = TOK_LIST;
          unique case (list_op)
            LOP_NEW:    net_meta.tag = hold_tag_r;
            LOP_BLOCKS: net_meta.tag = sort_meta.tag;
            default:    net_meta.tag = out_tok_meta.tag;
          endcase
        end
      end
    endcase
  end

  ty_topk_merge #(
      .META_W($bits(tok_meta_t))
  ) u_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(net_valid),
      .i_a    (net_a),
      .i_b    (net_b),
      .i_meta (net_meta),
      .o_valid(out_tok_valid),
      .o_ent  (out_tok_ent),
      .o_meta (out_tok_meta)
  );

  // Hold one pair for its list slot; later pairs circle until it leaves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hold_valid_r <= 1'b0;
    end else if (hold_load) begin
      hold_valid_r <= 1'b1;
    end else if (hold_pop) begin
      hold_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_load) begin
      hold_r     <= out_tok_ent;
      hold_tag_r <= out_tok_meta.tag;
    end
  end

  // A fold of two out of three lists goes on to meet the third
  assign fold_final = (head_tokens_r == TOKEN_CNT_W'(2));

  // Fold registers hold lists of the oldest query
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fold1_valid_r <= 1'b0;
      fold2_valid_r <= 1'b0;
      fold_part_r   <= 1'b0;
    end else begin
      if (fold_issue && !fold_final && !fold_part_r) begin
        fold_part_r <= 1'b1;
      end else if (fold_meet || (fold_issue && fold_part_r)) begin
        fold_part_r <= 1'b0;
      end
      if (fold1_load || fold_return) begin
        fold1_valid_r <= 1'b1;
      end else if (fold_issue || fold_meet) begin
        fold1_valid_r <= 1'b0;
      end
      if (fold2_load) begin
        fold2_valid_r <= 1'b1;
      end else if (fold_issue) begin
        fold2_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fold1_load || fold_return) begin
      fold1_r     <= out_tok_ent;
      fold1_tag_r <= out_tok_meta.tag;
    end
    if (fold2_load) fold2_r <= out_tok_ent;
  end

  // Query table: lists held, pairs on the way and whether the last blocks have issued
  always_comb begin
    tokens_nxt   = tokens_r;
    sealed_nxt   = sealed_r;
    pending_nxt  = pending_r;
    head_tag_nxt = head_tag_r;
    if (list_op == LOP_NEW) begin
      tokens_nxt[hold_tag_r] = tokens_r[hold_tag_r] + 1'b1;
    end
    if (list_issue) begin
      tokens_nxt[sort_meta.tag] = tokens_r[sort_meta.tag] + 1'b1;
    end
    if (fold_issue || fold_meet) begin
      tokens_nxt[head_tag_r] = tokens_r[head_tag_r] - 1'b1;
    end
    if (pair_issue) begin
      pending_nxt[sort_meta.tag] = pending_r[sort_meta.tag] + 1'b1;
    end
    if (hold_pop) begin
      pending_nxt[hold_tag_r] = pending_r[hold_tag_r] - 1'b1;
    end
    if (blocks_issue && sort_meta.last) begin
      sealed_nxt[sort_meta.tag] = 1'b1;
    end
    if (emit) begin
      tokens_nxt[head_tag_r] = '0;
      sealed_nxt[head_tag_r] = 1'b0;
      head_tag_nxt           = head_tag_r + 1'b1;
    end
  end

  // Look up the oldest query a cycle ahead, to keep the table read off the slot decisions. A query
  // closes once its last blocks have issued and none of its pairs is still on the way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_tag_r    <= '0;
      sealed_r      <= '0;
      pending_r     <= '0;
      tokens_r      <= '0;
      head_closed_r <= 1'b0;
      head_tokens_r <= '0;
    end else begin
      head_tag_r    <= head_tag_nxt;
      sealed_r      <= sealed_nxt;
      pending_r     <= pending_nxt;
      tokens_r      <= tokens_nxt;
      head_closed_r <= sealed_nxt[head_tag_nxt] && (pending_nxt[head_tag_nxt] == '0);
      head_tokens_r <= tokens_nxt[head_tag_nxt];
    end
  end

  // Result of the oldest query
  always_comb begin
    logic [SEL_CNT_W-1:0] capped_found;

    capped_found   = (info.found < CAND_CNT_W'(k_count)) ? SEL_CNT_W'(info.found) : SEL_CNT_W'(k_count);

    sel_nxt.qidx = info.qidx;
    sel_nxt.found = info.found;
    sel_nxt.n_sel = capped_found;
    sel_nxt.capped = info.capped;
    for (int lane = 0; lane < MAX_K; lane++) begin
      sel_nxt.sel[lane] = ((SEL_CNT_W + 1)'(lane) < k_count) ? out_tok_ent[lane] : ENT_NONE;
    end

    meta_nxt.qidx             = info.qidx;
    meta_nxt.found            = info.found;
    meta_nxt.n_sel            = sel_nxt.n_sel;
    meta_nxt.flags            = '0;
    meta_nxt.flags[FLAG_CAP]  = info.capped;
    meta_nxt.flags[FLAG_FEW]  = ((SEL_CNT_W + 1)'(sel_nxt.n_sel) < k_count);
    meta_nxt.flags[FLAG_NONE] = (sel_nxt.n_sel == '0);
    for (int lane = 0; lane < MAX_K; lane++) begin
      meta_nxt.idx[lane] = sel_nxt.sel[lane].key[POINT_IDX_W-1:0];
    end
  end

  // Output registers with their own handshakes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sel_valid_r  <= 1'b0;
      meta_valid_r <= 1'b0;
    end else begin
      if (emit) begin
        sel_valid_r  <= 1'b1;
        meta_valid_r <= 1'b1;
      end else begin
        if (i_sel_ready) sel_valid_r <= 1'b0;
        if (i_meta_ready) meta_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      sel_r  <= sel_nxt;
      meta_r <= meta_nxt;
    end
  end

  assign o_sel_valid  = sel_valid_r && i_rst_n;
  assign o_sel        = sel_r;
  assign o_meta_valid = meta_valid_r && i_rst_n;
  assign o_meta       = meta_r;

`ifndef SYNTHESIS
  a_dist_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_dist_valid && !o_dist_ready |=> i_dist_valid && $stable(
      i_dist
  ));
  a_sel_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_sel_valid && !i_sel_ready |=> o_sel_valid && $stable(
      o_sel
  ));
  a_meta_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_meta_valid && !i_meta_ready |=> o_meta_valid && $stable(
      o_meta
  ));
  a_slot_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    out_tok_valid |-> (pair_phase ? (out_tok_meta.kind inside {TOK_PAIR, TOK_FOLD}) : (out_tok_meta.kind == TOK_LIST)));
  a_info_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) info_push |-> info_ready);
  a_info_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) emit |-> info_valid && info_count != '0);
  a_pair_same_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    sort_valid && low_valid_r |-> sort_meta.tag == low_tag_r);
  a_fold_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) fold1_valid_r |-> fold1_tag_r == head_tag_r);
  a_fold2_with_fold1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) fold2_valid_r |-> fold1_valid_r);
  a_fold_returns_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) fold_return |-> !fold1_valid_r);
  a_emit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(emit_fold && fold_issue));
  a_token_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    list_op == LOP_NEW |-> tokens_r[hold_tag_r] != '1);
  a_token_limit_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) list_issue |-> tokens_r[sort_meta.tag] != '1);
  a_pairs_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    hold_load |-> out_tok_meta.seq == hold_seq_r);
  a_pending_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    hold_pop |-> pending_r[hold_tag_r] != '0);
  a_inflight_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) inflight_r <= QUERY_CNT_W'(QUERY_SLOTS));
  a_third_list_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    list_phase && out_tok_valid && (out_tok_meta.kind == TOK_LIST) && !(hold_valid_r && (hold_tag_r == out_tok_meta.tag))
    && (out_tok_meta.tag == head_tag_r) && head_closed_r && fold_part_r |-> !fold1_valid_r);
  a_head_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    head_closed_r == (sealed_r[head_tag_r] && (pending_r[head_tag_r] == '0)) && head_tokens_r == tokens_r[head_tag_r]);
`endif

endmodule
