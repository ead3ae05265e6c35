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
  localparam int unsigned ENT_W = $bits(sort_ent_t);

  // Job shape
  logic        [    SEL_CNT_W:0] k_count;

  // Input
  logic                          in_ready;
  logic                          in_valid;
  dist_blk_t                     in_blk;
  logic                          accept;
  logic                          take;
  logic        [QUERY_CNT_W-1:0] inflight_r;
  logic        [QUERY_CNT_W-1:0] inflight_nxt;
  logic                          room_r;
  tag_t                          in_tag_r;
  logic        [BLOCK_CNT_W-1:0] blk_found;
  logic        [ CAND_CNT_W-1:0] found_sum;
  logic                          capped_sum;
  weight_t                       blocks_sum;
  logic        [ CAND_CNT_W-1:0] found_acc_r;
  logic                          capped_acc_r;
  weight_t                       blocks_acc_r;

  // Query information, in order
  logic                          info_push;
  query_info_t                   info_in;
  logic                          info_ready;
  logic                          info_fifo_valid;
  logic                          info_fifo_ready;
  query_info_t                   info_fifo;
  logic                          info_valid;
  query_info_t                   info;

  // Block sorter and queue
  logic                          sort_adv;
  logic                          sort_valid;
  block_t                        sort_ent;
  blk_meta_t                     sort_meta;
  block_t      [QUEUE_DEPTH-1:0] queue_r;
  block_t      [QUEUE_DEPTH-1:0] queue_nxt;
  logic        [QUEUE_CNT_W-1:0] queue_count;
  logic        [            1:0] queue_pop;
  logic                          queue_push;
  logic        [QUEUE_CNT_W-1:0] queue_kept;

  // Schedule
  logic                          op_a_out;
  logic                          op_a_queue;
  logic                          op_a_none;
  logic                          next_b_queue;
  logic        [  LIST_REGS-1:0] next_partner;
  logic                          op_valid;
  tok_meta_t                     op_meta;
  logic        [  LIST_REGS-1:0] list_load;
  logic                          emit;
  logic        [  LIST_REGS-1:0] emit_list;
  logic                          out_free;

  // Merge network and list registers
  list_t                         net_a;
  list_t                         operand_b_nxt;
  list_t                         operand_b_r;
  logic                          out_tok_valid;
  list_t                         out_tok_ent;
  tok_meta_t                     out_tok_meta;
  logic                          pre_tok_valid;
  // The decision reads only the tag one stage early
  // verilator lint_off UNUSEDSIGNAL
  tok_meta_t                     pre_tok_meta;
  // verilator lint_on UNUSEDSIGNAL
  list_t       [  LIST_REGS-1:0] list_r;
  list_t                         result;

  // Outputs
  logic                          sel_valid_r;
  sel_t                          sel_r;
  logic                          meta_valid_r;
  rec_meta_t                     meta_r;
  sel_t                          sel_nxt;
  rec_meta_t                     meta_nxt;

  // Register the k code, which only shapes the result
  always_ff @(posedge i_clk) begin
    k_count <= (SEL_CNT_W + 1)'(k_of(i_cfg.k_log2_div8));
  end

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

  assign o_dist_ready = in_ready && room_r;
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
    blocks_sum = (in_blk.first ? '0 : blocks_acc_r) + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_tag_r     <= '0;
      found_acc_r  <= '0;
      capped_acc_r <= 1'b0;
      blocks_acc_r <= '0;
    end else if (take) begin
      found_acc_r  <= found_sum;
      capped_acc_r <= capped_sum;
      blocks_acc_r <= blocks_sum;
      if (in_blk.last) in_tag_r <= in_tag_r + 1'b1;
    end
  end

  assign info_push      = take && in_blk.last;
  assign info_in.qidx   = in_blk.qidx;
  assign info_in.found  = found_sum;
  assign info_in.capped = capped_sum;
  assign info_in.blocks = blocks_sum;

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
      .o_valid(info_fifo_valid),
      .i_ready(info_fifo_ready),
      .o_data (info_fifo),
      // verilator lint_off PINCONNECTEMPTY
      // The query count limits what the FIFO holds
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Hold the head query's counts in flops, because the emit decision compares them
  ty_skid #(
      .DATA_W($bits(query_info_t))
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(info_fifo_valid),
      .o_ready(info_fifo_ready),
      .i_data (info_fifo),
      .o_valid(info_valid),
      .i_ready(emit),
      .o_data (info)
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

  assign out_free = !sel_valid_r && !meta_valid_r;

  // Schedule
  ty_topk_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_out_valid   (out_tok_valid),
      .i_out_meta    (out_tok_meta),
      .i_pre_valid   (pre_tok_valid),
      .i_pre_tag     (pre_tok_meta.tag),
      .i_sort_valid  (sort_valid),
      .i_sort_meta   (sort_meta),
      .o_sort_adv    (sort_adv),
      .i_head_valid  (info_valid),
      .i_head_blocks (info.blocks),
      .i_out_free    (out_free),
      .o_queue_count (queue_count),
      .o_queue_pop   (queue_pop),
      .o_queue_push  (queue_push),
      .o_op_a_out    (op_a_out),
      .o_op_a_queue  (op_a_queue),
      .o_op_a_none   (op_a_none),
      .o_next_b_queue(next_b_queue),
      .o_next_partner(next_partner),
      .o_op_valid    (op_valid),
      .o_op_meta     (op_meta),
      .o_list_load   (list_load),
      .o_emit        (emit),
      .o_emit_list   (emit_list)
  );

  // Shift the block queue by the blocks taken and append the sorted block
  assign queue_kept = queue_count - QUEUE_CNT_W'(queue_pop);

  always_comb begin
    queue_nxt = queue_r;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if ((queue_pop == 2'd1) && (entry + 1 < QUEUE_DEPTH)) begin
        queue_nxt[entry] = queue_r[entry+1];
      end else if ((queue_pop == 2'd2) && (entry + 2 < QUEUE_DEPTH)) begin
        queue_nxt[entry] = queue_r[entry+2];
      end
      if (queue_push && (QUEUE_CNT_W'(entry) == queue_kept)) queue_nxt[entry] = sort_ent;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  // Select the second operand a cycle ahead, so that only the first one is multiplexed in front of
  // the pair-min stage. The selects are decoded per source first, so that each fans out once.
  always_comb begin
    logic                   take_sort;
    logic [QUEUE_DEPTH-1:1] take_queue;
    logic [  LIST_REGS-1:0] take_list;
    logic                   take_out;
    logic                   fill_low;
    logic                   fill_high;

    take_sort = next_b_queue && queue_push && (queue_kept == QUEUE_CNT_W'(1));
    for (int entry = 1; entry < QUEUE_DEPTH; entry++) begin
      take_queue[entry] = next_b_queue && !take_sort && (int'(queue_pop) == entry - 1);
    end
    take_list = next_partner & ~list_load;
    take_out  = (next_partner & list_load) != '0;
    fill_high = (next_partner == '0);
    fill_low  = fill_high && !next_b_queue;

    for (int lane = 0; lane < MERGE_W; lane++) begin
      operand_b_nxt[lane] = {ENT_W{take_out}} & out_tok_ent[lane];
      for (int reg_idx = 0; reg_idx < LIST_REGS; reg_idx++) begin
        operand_b_nxt[lane] |= {ENT_W{take_list[reg_idx]}} & list_r[reg_idx][lane];
      end
      if (lane < BLOCK_W) begin
        operand_b_nxt[lane] |= {ENT_W{take_sort}} & sort_ent[lane];
        for (int entry = 1; entry < QUEUE_DEPTH; entry++) begin
          operand_b_nxt[lane] |= {ENT_W{take_queue[entry]}} & queue_r[entry][lane];
        end
        operand_b_nxt[lane] |= {ENT_W{fill_low}};
      end else begin
        operand_b_nxt[lane] |= {ENT_W{fill_high}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    operand_b_r <= operand_b_nxt;
  end

  // Select the first operand from flops only, as an AND-OR of one-hot selects
  always_comb begin
    for (int lane = 0; lane < MERGE_W; lane++) begin
      net_a[lane] = op_a_out ? out_tok_ent[lane] : ENT_NONE;
      if (lane < BLOCK_W) begin
        net_a[lane] = ({ENT_W{op_a_out}} & out_tok_ent[lane]) |
            ({ENT_W{op_a_queue}} & queue_r[0][lane]) | {ENT_W{op_a_none}};
      end
    end
  end

  ty_topk_merge #(
      .META_W($bits(tok_meta_t))
  ) u_merge (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_valid    (op_valid),
      .i_a        (net_a),
      .i_b        (operand_b_r),
      .i_meta     (op_meta),
      .o_valid    (out_tok_valid),
      .o_ent      (out_tok_ent),
      .o_meta     (out_tok_meta),
      .o_pre_valid(pre_tok_valid),
      .o_pre_meta (pre_tok_meta)
  );

  // Park tokens in the list registers
  always_ff @(posedge i_clk) begin
    for (int reg_idx = 0; reg_idx < LIST_REGS; reg_idx++) begin
      if (list_load[reg_idx]) list_r[reg_idx] <= out_tok_ent;
    end
  end

  // Result of the head query
  always_comb begin
    logic [SEL_CNT_W-1:0] capped_found;

    result = out_tok_ent;
    for (int reg_idx = 0; reg_idx < LIST_REGS; reg_idx++) begin
      if (emit_list[reg_idx]) result = list_r[reg_idx];
    end

    capped_found   = (info.found < CAND_CNT_W'(k_count)) ? SEL_CNT_W'(info.found) : SEL_CNT_W'(k_count);

    sel_nxt.qidx = info.qidx;
    sel_nxt.found = info.found;
    sel_nxt.n_sel = capped_found;
    sel_nxt.capped = info.capped;
    for (int lane = 0; lane < MAX_K; lane++) begin
      sel_nxt.sel[lane] = ((SEL_CNT_W + 1)'(lane) < k_count) ? result[lane] : ENT_NONE;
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

  assign o_sel_valid  = sel_valid_r;
  assign o_sel        = sel_r;
  assign o_meta_valid = meta_valid_r;
  assign o_meta       = meta_r;

`ifndef SYNTHESIS
  list_t operand_b_now;

  always_comb begin
    operand_b_now = {MERGE_W{ENT_NONE}};
    if (u_sched.decision_r.b_queue) operand_b_now[BLOCK_W-1:0] = queue_r[1];
    for (int reg_idx = 0; reg_idx < LIST_REGS; reg_idx++) begin
      if (u_sched.decision_r.partner[reg_idx]) operand_b_now = list_r[reg_idx];
    end
  end

  a_operand_b_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) op_valid |-> operand_b_r == operand_b_now);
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
  a_valid_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_sel_valid && !o_meta_valid);
  a_info_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) info_push |-> info_ready);
  a_info_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) emit |-> info_valid);
  a_inflight_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) inflight_r <= QUERY_CNT_W'(QUERY_SLOTS));
  a_query_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    take |-> in_blk.first || (32'(blocks_acc_r) < MAX_BLOCKS));
  a_token_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    u_sched.tokens_r == TOKEN_CNT_W'($countones(
      u_merge.valid_r
  )) + TOKEN_CNT_W'($countones(
      u_sched.list_valid_r
  )));
  a_result_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    emit |-> (result[0].key <= result[1].key) && (result[MERGE_W-2].key <= result[MERGE_W-1].key));
`endif

endmodule
