// Selector testbench: distance lanes and top-k against a NumPy sort

module tb_topk;

  import ty_pta_pkg::*;

  localparam int unsigned WATCHDOG_PER_BLOCK = 64;
  localparam int unsigned WATCHDOG_BASE = 2000;

  typedef struct {
    int unsigned           qidx;
    int unsigned           found;
    int unsigned           nsel;
    int unsigned           flags;
    logic [SORT_KEY_W-1:0] key[MAX_K];
    int unsigned           slot[MAX_K];
    int unsigned           pos[MAX_K];
    int unsigned           off[MAX_K];
  } expect_t;

  logic      clk;
  logic      rst_n;
  job_cfg_t  cfg;
  logic      cand_valid;
  logic      cand_ready;
  cand_blk_t cand;
  logic      dist_valid;
  logic      dist_ready;
  dist_blk_t dist_blk;
  logic      query_done;
  logic      sel_valid;
  logic      sel_ready;
  sel_t      sel;
  logic      meta_valid;
  logic      meta_ready;
  rec_meta_t meta;

  cand_blk_t blocks     [$];
  expect_t   expects    [$];
  int        sel_seen;
  int        meta_seen;
  int        done_seen;
  int        errors;
  int        checks;
  longint    cycle;
  longint    sel_cycle  [$];
  logic      full_rate;
  logic      slow_out;
  longint    budget;
  longint    first_in;
  longint    last_out;
  int        rate_checks;
  int        mid_query_flushes;
  int        parks;
  int        merges;
  int        recirculations;
  int        list_emits;
  int        early_tokens;
  logic      running;
  logic      flush;
  logic      no_first_gap;
  int        lanes_in;
  int        lanes_out;
  int        queries_in;
  int        sel_out;
  int        meta_out;
  int        flushes;

  ty_dist #(
      .RADIUS_EN(1'b1)
  ) u_dist (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_cfg       (cfg),
      .i_cand_valid(cand_valid),
      .o_cand_ready(cand_ready),
      .i_cand      (cand),
      .o_dist_valid(dist_valid),
      .i_dist_ready(dist_ready),
      .o_dist      (dist_blk),
      .o_query_done(query_done)
  );

  ty_topk u_topk (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_cfg       (cfg),
      .i_dist_valid(dist_valid),
      .o_dist_ready(dist_ready),
      .i_dist      (dist_blk),
      .o_sel_valid (sel_valid),
      .i_sel_ready (sel_ready),
      .o_sel       (sel),
      .o_meta_valid(meta_valid),
      .i_meta_ready(meta_ready),
      .o_meta      (meta)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a run that has already failed, so that a broken selector cannot flood the log
  localparam int ERROR_LIMIT = 200;

  always @(posedge clk) begin
    if (errors > ERROR_LIMIT) begin
      $error("tb_topk: FAILED, stopped after %0d errors", errors);
      $finish;
    end
  end

  // Compare one selector result with the model
  function automatic int check_sel(input expect_t exp_r, input sel_t got, input int k);
    int mismatches;
    mismatches = 0;
    if (got.qidx != QUERY_IDX_W'(exp_r.qidx) || got.found != CAND_CNT_W'(exp_r.found)
        || got.n_sel != SEL_CNT_W'(exp_r.nsel) || got.capped != exp_r.flags[FLAG_CAP]) begin
      mismatches++;
      $display("tb_topk: sel header mismatch qidx %0d: got found %0d n_sel %0d cap %0d, want %0d %0d %0d", exp_r.qidx,
               got.found, got.n_sel, got.capped, exp_r.found, exp_r.nsel, exp_r.flags[FLAG_CAP]);
    end
    for (int i = 0; i < MAX_K; i++) begin
      if (i < int'(exp_r.nsel)) begin
        if (got.sel[i].key != exp_r.key[i] || got.sel[i].slot != SLOT_W'(exp_r.slot[i])
            || got.sel[i].pos != PAGE_POS_W'(exp_r.pos[i]) || got.sel[i].off != OFFSET_W'(exp_r.off[i])) begin
          mismatches++;
          $display("tb_topk: qidx %0d entry %0d got key %h slot %0d, want key %h slot %0d", exp_r.qidx, i,
                   got.sel[i].key, got.sel[i].slot, exp_r.key[i], exp_r.slot[i]);
        end
      end else if (got.sel[i].key != KEY_INVALID) begin
        mismatches++;
        $display("tb_topk: qidx %0d entry %0d beyond n_sel holds key %h (k %0d)", exp_r.qidx, i, got.sel[i].key, k);
      end
    end
    return mismatches;
  endfunction

  function automatic int check_meta(input expect_t exp_r, input rec_meta_t got);
    int mismatches;
    mismatches = 0;
    if (got.qidx != QUERY_IDX_W'(exp_r.qidx) || got.found != CAND_CNT_W'(exp_r.found)
        || got.n_sel != SEL_CNT_W'(exp_r.nsel) || got.flags != 3'(exp_r.flags)) begin
      mismatches++;
      $display("tb_topk: meta header mismatch qidx %0d: got found %0d n_sel %0d flags %b, want %0d %0d %b", exp_r.qidx,
               got.found, got.n_sel, got.flags, exp_r.found, exp_r.nsel, 3'(exp_r.flags));
    end
    for (int i = 0; i < MAX_K; i++) begin
      logic [POINT_IDX_W-1:0] want;
      want = (i < int'(exp_r.nsel)) ? exp_r.key[i][POINT_IDX_W-1:0] : NO_POINT;
      if (got.idx[i] != want) begin
        mismatches++;
        $display("tb_topk: qidx %0d index %0d got %h want %h", exp_r.qidx, i, got.idx[i], want);
      end
    end
    return mismatches;
  endfunction

  // Output handshakes
  always @(posedge clk) begin
    if (rst_n && running) begin
      if (sel_valid && sel_ready) begin
        if (sel_seen >= expects.size()) begin
          errors++;
          $display("tb_topk: unexpected selector result");
        end else begin
          errors += check_sel(expects[sel_seen], sel, k_of(cfg.k_log2_div8));
          checks++;
        end
        sel_cycle.push_back(cycle);
        sel_seen++;
      end
      if (meta_valid && meta_ready) begin
        if (meta_seen >= expects.size()) begin
          errors++;
          $display("tb_topk: unexpected record header");
        end else begin
          errors += check_meta(expects[meta_seen], meta);
          checks++;
        end
        meta_seen++;
      end
      if (query_done) done_seen++;
    end
  end

  // Nothing leaves the lanes or the selector ahead of its input since the last reset or flush
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lanes_in   <= 0;
      lanes_out  <= 0;
      queries_in <= 0;
      sel_out    <= 0;
      meta_out   <= 0;
    end else begin
      if (dist_valid && lanes_out >= lanes_in) begin
        errors++;
        $display("tb_topk: distance block %0d out with %0d blocks in since the last reset or flush",
                 lanes_out + 1, lanes_in);
      end
      if (sel_valid && sel_out >= queries_in) begin
        errors++;
        $display("tb_topk: selector result with no query closed since the last reset or flush");
      end
      if (meta_valid && meta_out >= queries_in) begin
        errors++;
        $display("tb_topk: record header with no query closed since the last reset or flush");
      end
      lanes_in   <= lanes_in + int'(cand_valid && cand_ready);
      lanes_out  <= lanes_out + int'(dist_valid && dist_ready);
      queries_in <= queries_in + int'(dist_valid && dist_ready && dist_blk.last);
      sel_out    <= sel_out + int'(sel_valid && sel_ready);
      meta_out   <= meta_out + int'(meta_valid && meta_ready);
    end
  end

  // Time the segment from the first block into the selector to the last result out
  always @(posedge clk) begin
    if (rst_n && running) begin
      if (dist_valid && dist_ready && first_in < 0) first_in = cycle;
      if ((sel_valid && sel_ready) || (meta_valid && meta_ready)) last_out = cycle;
    end
  end

  // Count the schedule's cases
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (u_topk.u_sched.park) parks++;
      if (u_topk.u_sched.op_merge) merges++;
      if (u_topk.u_sched.decision_r.kind == ty_topk_pkg::OP_RECIRC) recirculations++;
      if (u_topk.u_sched.emit_list != '0) list_emits++;
      if (u_topk.out_tok_valid && !u_topk.info_valid) early_tokens++;
    end
  end

  // Output readiness
  always @(negedge clk) begin
    if (slow_out) begin
      sel_ready  <= ($urandom_range(0, 3) == 0);
      meta_ready <= ($urandom_range(0, 2) == 0);
    end else begin
      sel_ready  <= full_rate || ($urandom_range(0, 3) != 0);
      meta_ready <= full_rate || ($urandom_range(0, 4) != 0);
    end
  end

  // Read one segment of the vector file
  task automatic read_segment(int fd, output int nquery, output int ok, output string name);
    string       tag;
    int unsigned kcode;
    int unsigned radius_on;
    int unsigned rate;
    longint      radius_sq;
    int          code;

    ok   = 0;
    code = $fscanf(fd, "%s", tag);
    if (code != 1) return;
    if (tag != "S") begin
      $error("tb_topk: vector file out of step at '%s'", tag);
      return;
    end
    code            = $fscanf(fd, "%d %d %d %d %d %s", kcode, radius_on, radius_sq, nquery, rate, name);
    cfg             = '0;
    cfg.opcode      = OP_ATTN;
    cfg.k_log2_div8 = 2'(kcode);
    cfg.radius_on   = radius_on[0];
    cfg.radius_sq   = 32'(radius_sq);
    full_rate       = (rate == 1);
    slow_out        = (rate == 2);
    budget          = 0;
    blocks.delete();
    expects.delete();
    for (int q = 0; q < nquery; q++) begin
      int unsigned qidx;
      int          qx;
      int          qy;
      int          qz;
      int          nblocks;
      expect_t     exp_r;
      code = $fscanf(fd, "%s %d %d %d %d %d", tag, qidx, qx, qy, qz, nblocks);
      if (code != 6 || tag != "Q") begin
        $error("tb_topk: bad query line in %s", name);
        return;
      end
      budget += nblocks + 2;
      for (int b = 0; b < nblocks; b++) begin
        cand_blk_t   blk;
        int unsigned first;
        int unsigned last;
        int unsigned capped;
        code = $fscanf(fd, "%s %d %d %d", tag, first, last, capped);
        if (code != 4 || tag != "B") begin
          $error("tb_topk: bad block line in %s", name);
          return;
        end
        blk.query.qidx = QUERY_IDX_W'(qidx);
        blk.query.x    = COORD_W'(qx);
        blk.query.y    = COORD_W'(qy);
        blk.query.z    = COORD_W'(qz);
        blk.first      = first[0];
        blk.last       = last[0];
        blk.capped     = capped[0];
        for (int lane = 0; lane < DIST_LANES; lane++) begin
          int valid;
          int x;
          int y;
          int z;
          int idx;
          int slot;
          int pos;
          int off;
          code = $fscanf(fd, "%d %d %d %d %d %d %d %d", valid, x, y, z, idx, slot, pos, off);
          if (code != 8) begin
            $error("tb_topk: short block in %s", name);
            return;
          end
          blk.cand[lane].valid = valid[0];
          blk.cand[lane].x     = COORD_W'(x);
          blk.cand[lane].y     = COORD_W'(y);
          blk.cand[lane].z     = COORD_W'(z);
          blk.cand[lane].idx   = POINT_IDX_W'(idx);
          blk.cand[lane].slot  = SLOT_W'(slot);
          blk.cand[lane].pos   = PAGE_POS_W'(pos);
          blk.cand[lane].off   = OFFSET_W'(off);
        end
        blocks.push_back(blk);
      end
      code = $fscanf(fd, "%s %d %d %d", tag, exp_r.found, exp_r.nsel, exp_r.flags);
      if (code != 4 || tag != "E") begin
        $error("tb_topk: bad expect line in %s", name);
        return;
      end
      exp_r.qidx = qidx;
      for (int i = 0; i < int'(exp_r.nsel); i++) begin
        code = $fscanf(fd, "%h %d %d %d", exp_r.key[i], exp_r.slot[i], exp_r.pos[i], exp_r.off[i]);
      end
      expects.push_back(exp_r);
    end
    ok = 1;
  endtask

  // Drive the blocks of a segment
  task automatic drive_blocks();
    drive_range(blocks.size());
  endtask

  task automatic drive_range(int count);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      cand_valid = 1'b0;
      while (!full_rate && !(no_first_gap && i == 0) && $urandom_range(0, 3) == 0) @(negedge clk);
      cand_valid = 1'b1;
      cand       = blocks[i];
      @(posedge clk);
      while (!cand_ready) @(posedge clk);
    end
    @(negedge clk);
    cand_valid = 1'b0;
  endtask

  initial begin
    string  path;
    string  name;
    int     fd;
    int     nquery;
    int     ok;
    int     segments;
    longint start;

    errors     = 0;
    checks     = 0;
    cycle      = 0;
    segments   = 0;
    running    = 1'b0;
    flush      = 1'b0;
    no_first_gap = 1'b0;
    flushes    = 0;
    full_rate  = 1'b0;
    slow_out   = 1'b0;
    rate_checks = 0;
    mid_query_flushes = 0;
    parks      = 0;
    merges     = 0;
    recirculations = 0;
    list_emits = 0;
    early_tokens = 0;
    cand_valid = 1'b0;
    cand       = '0;
    cfg        = '0;
    rst_n      = 1'b0;
    if (!$value$plusargs("vectors=%s", path)) path = "build/select/topk_vec.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("tb_topk: cannot open %s", path);
      $finish;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    forever begin
      read_segment(fd, nquery, ok, name);
      if (!ok) break;

      // Cut every third segment with a flush in mid-stream, then run it whole
      if (segments % 3 == 1) begin
        int cut;
        cut = 1 + $urandom_range(0, blocks.size() - 1);
        while (cut < blocks.size() && blocks[cut-1].last) cut++;
        if (!blocks[cut-1].last) mid_query_flushes++;
        sel_seen  = 0;
        meta_seen = 0;
        done_seen = 0;
        running   = 1'b1;
        drive_range(cut);
        repeat ($urandom_range(0, 12)) @(negedge clk);
        running = 1'b0;
        flush   = 1'b1;
        repeat (2) @(negedge clk);
        flush = 1'b0;
        flushes++;
        no_first_gap = 1'b1;
      end
      sel_seen  = 0;
      meta_seen = 0;
      done_seen = 0;
      sel_cycle.delete();
      first_in = -1;
      last_out = -1;
      running  = 1'b1;
      start    = cycle;
      fork
        drive_blocks();
        begin
          longint limit;
          limit = WATCHDOG_BASE + WATCHDOG_PER_BLOCK * blocks.size();
          while ((sel_seen < nquery || meta_seen < nquery) && cycle - start < limit) @(posedge clk);
          if (sel_seen < nquery || meta_seen < nquery) begin
            $error("tb_topk: %s timed out after %0d cycles with %0d of %0d results", name, limit, sel_seen, nquery);
            $finish;
          end
        end
      join
      no_first_gap = 1'b0;
      repeat (20) @(posedge clk);
      running = 1'b0;
      if (done_seen != nquery) begin
        errors++;
        $display("tb_topk: %s saw %0d query ends from the lanes, want %0d", name, done_seen, nquery);
      end
      if (full_rate && sel_cycle.size() > 1) begin
        real per_query;
        real per_query_budget;
        per_query = real'(sel_cycle[$] - sel_cycle[0]) / real'(sel_cycle.size() - 1);
        per_query_budget = real'(budget) / real'(nquery);
        $display("tb_topk: %s %0d queries, %0d blocks, %0.2f cycles a query against %0.2f, first result after %0d cycles",
                 name, nquery, blocks.size(), per_query, per_query_budget, sel_cycle[0] - start);
        $display("tb_topk: %s took %0d cycles from the first block in to the last result out, budget %0d", name,
                 last_out - first_in + 1, budget);
        rate_checks++;
        if (per_query > per_query_budget || last_out - first_in + 1 > budget) begin
          errors++;
          $display("tb_topk: %s missed the rate of B + 2 cycles a query", name);
        end
      end else begin
        $display("tb_topk: %s %0d queries, %0d blocks, done in %0d cycles", name, nquery, blocks.size(), cycle - start);
      end
      segments++;
    end

    $fclose(fd);
    $display("tb_topk: %0d segments, %0d checks, %0d errors, %0d flushes in mid-stream", segments, checks,
             errors, flushes);
    $display("tb_topk: %0d rate checks, %0d flushes in mid-query", rate_checks, mid_query_flushes);
    $display("tb_topk: %0d parks, %0d merges, %0d recirculations, %0d results from list registers", parks, merges,
             recirculations, list_emits);
    $display("tb_topk: %0d tokens left the network before the head query's last block arrived", early_tokens);
    if (early_tokens == 0) begin
      errors++;
      $display("tb_topk: no token left the network ahead of its query's counts");
    end
    if (rate_checks == 0 || mid_query_flushes == 0) begin
      errors++;
      $display("tb_topk: no rate check or no flush in mid-query was run");
    end
    if (parks == 0 || merges == 0 || recirculations == 0 || list_emits == 0) begin
      errors++;
      $display("tb_topk: a case of the schedule was not reached");
    end
    if (flushes == 0) begin
      errors++;
      $display("tb_topk: no flush in mid-stream was run");
    end
    if (segments == 0 || checks == 0) $error("tb_topk: nothing was checked");
    if (errors != 0) $error("tb_topk: FAILED");
    else $display("tb_topk: PASSED");
    $finish;
  end

endmodule
