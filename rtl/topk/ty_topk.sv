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
  localparam int unsigned PAIR_CNT_W = $clog2(PAIR_DEPTH + 1);

  // Job shape
  logic                                             k32;
  logic        [      SEL_CNT_W:0]                  k_count;

  // Schedule
  logic        [      PHASE_W-1:0]                  phase_r;
  logic                                             pair_phase;
  logic                                             list_phase;

  // Input
  logic                                             in_ready;
  logic                                             in_valid;
  dist_blk_t                                        in_blk;
  logic                                             accept;
  logic                                             take;
  logic        [  QUERY_CNT_W-1:0]                  inflight_r;
  logic        [  QUERY_CNT_W-1:0]                  inflight_nxt;
  logic                                             room_r;
  tag_t                                             in_tag_r;
  logic        [  BLOCK_CNT_W-1:0]                  blk_found;
  logic        [   CAND_CNT_W-1:0]                  found_sum;
  logic                                             capped_sum;
  logic        [   CAND_CNT_W-1:0]                  found_acc_r;
  logic                                             capped_acc_r;

  // Query information, in order
  logic                                             info_push;
  query_info_t                                      info_in;
  logic                                             info_ready;
  logic                                             info_valid;
  query_info_t                                      info;
  logic        [   INFO_CNT_W-1:0]                  info_count;

  // Block sorter and pair builder
  logic                                             sort_adv;
  logic                                             sort_valid;
  block_t                                           sort_ent;
  blk_meta_t                                        sort_meta;
  logic                                             sort_to_low;
  logic                                             sort_completes;
  logic                                             pair_issue;
  logic                                             low_valid_r;
  block_t                                           low_r;
  tag_t                                             low_tag_r;

  // Merge network
  logic                                             net_valid;
  list_t                                            net_a;
  list_t                                            net_b;
  tok_meta_t                                        net_meta;
  logic                                             out_tok_valid;
  list_t                                            out_tok_ent;
  tok_meta_t                                        out_tok_meta;

  // Pair results
  logic                                             pair_push;
  pair_t                                            pair_in;
  logic                                             pair_push_ready;
  logic                                             pair_valid;
  pair_t                                            pair_head;
  logic                                             pair_pop;
  logic        [   PAIR_CNT_W-1:0]                  pair_count;
  logic        [PAIR_CREDIT_W-1:0]                  pair_credit_r;

  // Lists and fold
  list_op_e                                         list_op;
  logic                                             fold_load;
  logic                                             fold_clear;
  logic                                             emit;
  logic                                             fold_valid_r;
  list_t                                            fold_r;
  tag_t                                             fold_tag_r;
  tag_t                                             head_tag_r;
  logic        [  QUERY_SLOTS-1:0]                  closed_r;
  logic        [  QUERY_SLOTS-1:0][TOKEN_CNT_W-1:0] tokens_r;
  logic                                             out_free;

  // Outputs
  logic                                             sel_valid_r;
  sel_t                                             sel_r;
  logic                                             meta_valid_r;
  rec_meta_t                                        meta_r;
  sel_t                                             sel_nxt;
  rec_meta_t                                        meta_nxt;

  assign k32     = (i_cfg.k_log2_div8 == K_CODE_32);
  assign k_count = (SEL_CNT_W + 1)'(k_of(i_cfg.k_log2_div8));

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
  assign pair_issue     = sort_completes && pair_phase && (pair_credit_r != '0);
  assign sort_adv       = !sort_valid || sort_to_low || pair_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      low_valid_r <= 1'b0;
    end else if (sort_to_low) begin
      low_valid_r <= 1'b1;
    end else if (pair_issue) begin
      low_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sort_to_low) begin
      low_r     <= sort_ent;
      low_tag_r <= sort_meta.tag;
    end
  end

  // Credit for pair results, so that the pair FIFO never overflows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pair_credit_r <= PAIR_CREDIT_W'(PAIR_DEPTH);
    end else begin
      pair_credit_r <= pair_credit_r - PAIR_CREDIT_W'(pair_issue) + PAIR_CREDIT_W'(pair_pop);
    end
  end

  // Decide the list slot
  assign out_free = !sel_valid_r && !meta_valid_r;

  always_comb begin
    logic running;
    logic pair_match;
    logic folding;

    list_op    = LOP_NONE;
    fold_load  = 1'b0;
    fold_clear = 1'b0;
    emit       = 1'b0;

    running    = out_tok_valid && (out_tok_meta.kind == TOK_LIST);
    pair_match = pair_valid && (pair_head.tag == out_tok_meta.tag);
    folding    = running && (out_tok_meta.tag == head_tag_r) && closed_r[head_tag_r];

    if (list_phase) begin
      if (folding) begin
        if (fold_valid_r) begin
          list_op    = LOP_MERGE_FOLD;
          fold_clear = 1'b1;
        end else if (tokens_r[head_tag_r] == TOKEN_CNT_W'(1)) begin
          if (out_free) begin
            emit    = 1'b1;
            list_op = pair_valid ? LOP_NEW : LOP_NONE;
          end else begin
            list_op = LOP_RECIRC;
          end
        end else begin
          fold_load = 1'b1;
          list_op   = pair_valid ? LOP_NEW : LOP_NONE;
        end
      end else if (running) begin
        list_op = pair_match ? LOP_MERGE_PAIR : LOP_RECIRC;
      end else begin
        list_op = pair_valid ? LOP_NEW : LOP_NONE;
      end
    end
  end

  assign pair_pop = (list_op == LOP_NEW) || (list_op == LOP_MERGE_PAIR);

  // Network operands: pairs on even phases, lists on odd phases
  always_comb begin
    list_t list_a;
    list_t list_b;

    net_valid = 1'b0;
    net_a     = {MERGE_W{ENT_NONE}};
    net_b     = {MERGE_W{ENT_NONE}};
    net_meta  = '{kind: TOK_NONE, tag: '0, last: 1'b0};

    list_a    = {MERGE_W{ENT_NONE}};
    list_b    = {MERGE_W{ENT_NONE}};
    unique case (list_op)
      LOP_NEW: begin
        list_b = pair_head.ent;
      end
      LOP_MERGE_PAIR: begin
        list_a = out_tok_ent;
        list_b = pair_head.ent;
      end
      LOP_MERGE_FOLD: begin
        list_a = out_tok_ent;
        list_b = fold_r;
      end
      LOP_RECIRC: begin
        list_a = out_tok_ent;
      end
      default: ;
    endcase

    // Short lists keep only the lower half of each operand
    if (!k32) begin
      for (int lane = LIST_KEEP_SHORT; lane < MERGE_W; lane++) begin
        list_a[lane] = ENT_NONE;
        list_b[lane] = ENT_NONE;
      end
    end

    if (pair_issue) begin
      net_valid = 1'b1;
      net_a[BLOCK_W-1:0] = low_valid_r ? low_r : sort_ent;
      if (low_valid_r) net_b[BLOCK_W-1:0] = sort_ent;
      net_meta = '{kind: TOK_PAIR, tag: sort_meta.tag, last: sort_meta.last};
    end else if (list_op != LOP_NONE) begin
      net_valid = 1'b1;
      net_a     = list_a;
      net_b     = list_b;
      net_meta  = '{kind: TOK_LIST, tag: (list_op == LOP_NEW) ? pair_head.tag : out_tok_meta.tag, last: 1'b0};
    end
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

  // Pair results wait for their list slot
  assign pair_push    = pair_phase && out_tok_valid && (out_tok_meta.kind == TOK_PAIR);
  assign pair_in.ent  = out_tok_ent;
  assign pair_in.tag  = out_tok_meta.tag;
  assign pair_in.last = out_tok_meta.last;

  ty_fifo #(
      .DATA_W($bits(pair_t)),
      .DEPTH (PAIR_DEPTH)
  ) u_pairs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(pair_push),
      .o_ready(pair_push_ready),
      .i_data (pair_in),
      .o_valid(pair_valid),
      .i_ready(pair_pop),
      .o_data (pair_head),
      .o_count(pair_count)
  );

  // Fold register holds one list of the oldest query
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fold_valid_r <= 1'b0;
    end else if (fold_load) begin
      fold_valid_r <= 1'b1;
    end else if (fold_clear) begin
      fold_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fold_load) begin
      fold_r     <= out_tok_ent;
      fold_tag_r <= out_tok_meta.tag;
    end
  end

  // Query table: lists held and whether the last pair has been taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_tag_r <= '0;
      closed_r   <= '0;
      tokens_r   <= '0;
    end else begin
      if (list_op == LOP_NEW) begin
        tokens_r[pair_head.tag] <= tokens_r[pair_head.tag] + 1'b1;
      end
      if (list_op == LOP_MERGE_FOLD) begin
        tokens_r[head_tag_r] <= tokens_r[head_tag_r] - 1'b1;
      end
      if (pair_pop && pair_head.last) begin
        closed_r[pair_head.tag] <= 1'b1;
      end
      if (emit) begin
        tokens_r[head_tag_r] <= '0;
        closed_r[head_tag_r] <= 1'b0;
        head_tag_r           <= head_tag_r + 1'b1;
      end
    end
  end

  // Result of the oldest query
  always_comb begin
    logic [SEL_CNT_W-1:0] capped_found;

    capped_found   = (info.found < CAND_CNT_W'(k_count)) ? SEL_CNT_W'(info.found) : SEL_CNT_W'(k_count);

    sel_nxt.qidx   = info.qidx;
    sel_nxt.found  = info.found;
    sel_nxt.n_sel  = capped_found;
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
  a_pair_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    out_tok_valid |-> (out_tok_meta.kind == (pair_phase ? TOK_PAIR : TOK_LIST)));
  a_pair_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) pair_push |-> pair_push_ready);
  a_pair_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    pair_credit_r <= PAIR_CREDIT_W'(PAIR_DEPTH) && PAIR_CREDIT_W'(pair_count) <= PAIR_CREDIT_W'(PAIR_DEPTH) - pair_credit_r);
  a_info_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) info_push |-> info_ready);
  a_info_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) emit |-> info_valid && info_count != '0);
  a_pair_same_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    sort_valid && low_valid_r |-> sort_meta.tag == low_tag_r);
  a_fold_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) fold_valid_r |-> fold_tag_r == head_tag_r);
  a_token_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    list_op == LOP_NEW |-> tokens_r[pair_head.tag] != '1);
  a_inflight_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) inflight_r <= QUERY_CNT_W'(QUERY_SLOTS));
`endif

endmodule
