// Hash table unit testbench

module tb_ty_hash;
  import ty_pta_pkg::*;
  import ty_hash_ref_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int RAM_COUNT = 32;
  localparam int RAM_DEPTH = 128;
  localparam int STALL_LIMIT = 20_000;

  typedef hash_entry_t [3:0] tb_bucket_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Unit ports
  job_cfg_t                     cfg;
  logic                         flush;
  logic                         clear;
  logic                         attn_start;
  logic                         req_valid;
  logic                         req_ready;
  hash_req_t                    req;
  logic                         rsp_valid;
  logic                         rsp_ready;
  logic       [    COUNT_W-1:0] rsp_data;
  logic                         full;
  logic                         walk_start;
  logic                         walk_done;
  logic       [       PAGE_W:0] walk_pages;
  logic                         walk_overflow;
  logic       [OCCUPANCY_W-1:0] occupancy;
  logic       [            4:0] stash_high;
  logic                         query_valid;
  logic                         query_ready;
  query_t                       query;
  logic                         exp_valid;
  logic                         exp_ready;
  exp_query_t                   exp;
  logic                         page_valid;
  logic                         page_ready;
  page_pair_t                   page;
  logic                         dist_done;
  logic                         evt_capped;
  logic                         evt_stall;

  ty_hash u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (flush),
      .i_cfg          (cfg),
      .i_clear        (clear),
      .i_attn_start   (attn_start),
      .i_req_valid    (req_valid),
      .o_req_ready    (req_ready),
      .i_req          (req),
      .o_rsp_valid    (rsp_valid),
      .i_rsp_ready    (rsp_ready),
      .o_rsp_data     (rsp_data),
      .o_full         (full),
      .i_walk_start   (walk_start),
      .o_walk_done    (walk_done),
      .o_walk_pages   (walk_pages),
      .o_walk_overflow(walk_overflow),
      .o_occupancy    (occupancy),
      .o_stash_high   (stash_high),
      .i_query_valid  (query_valid),
      .o_query_ready  (query_ready),
      .i_query        (query),
      .o_exp_valid    (exp_valid),
      .i_exp_ready    (exp_ready),
      .o_exp          (exp),
      .o_page_valid   (page_valid),
      .i_page_ready   (page_ready),
      .o_page         (page),
      .i_dist_done    (dist_done),
      .o_evt_capped   (evt_capped),
      .o_evt_stall    (evt_stall)
  );

  hash_ref model;
  bit      verbose;
  int      errors;
  int      checks;
  longint  cycle;
  int      full_pulses;
  int      stall_cycles;
  int      capped_events;
  int      most_ahead;

  // Cycle count, watchdog and event counters
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
    if (rst_n && full) full_pulses <= full_pulses + 1;
    if (rst_n && evt_stall) stall_cycles <= stall_cycles + 1;
    if (rst_n && evt_capped) capped_events <= capped_events + 1;
  end

  // Every valid and ready output is low in reset, from the first reset edge on
  logic rst_held;

  always @(posedge clk) begin
    rst_held <= !rst_n;
    if (rst_held && !rst_n && (req_ready || rsp_valid || query_ready || exp_valid || page_valid)) begin
      $error("handshake output high in reset");
      errors++;
    end
  end

  // Snapshot of the bucket memories
  localparam int BUCKET_W = $bits(tb_bucket_t);

  logic [BUCKET_W-1:0] ram_copy[RAM_COUNT][RAM_DEPTH];
  logic                snap;

  // Each bucket memory is a row of 128x64 macros
  localparam int MACRO_W = 64;
  localparam int MACRO_COLS = (BUCKET_W + MACRO_W - 1) / MACRO_W;

  for (genvar r = 0; r < RAM_COUNT; r++) begin : g_peek
    for (genvar c = 0; c < MACRO_COLS; c++) begin : g_col
      localparam int RAM = r;
      localparam int LOW = c * MACRO_W;
      localparam int WIDTH = (BUCKET_W - LOW < MACRO_W) ? BUCKET_W - LOW : MACRO_W;
      always @(posedge clk) begin
        if (snap) begin
          for (int a = 0; a < RAM_DEPTH; a++) begin
            ram_copy[RAM][a][LOW+:WIDTH] =
                u_dut.g_ram[RAM].u_ram.g_macros.g_row[0].g_col[c].u_macro.g_128x64.u_macro.u_model.mem[a][WIDTH-1:0];
          end
        end
      end
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  // Hold reset for four cycles; what the caller drives next lands in the first cycle after it
  task automatic reset_release();
    rst_n <= 1'b0;
    tick(4);
    rst_n <= 1'b1;
  endtask

  task automatic reset_unit();
    reset_release();
    tick(1);
  endtask

  // Start a build: clear the table and the model
  task automatic start_build(int unsigned shift, int unsigned pool);
    cfg.opcode     <= OP_BUILD;
    cfg.edge_exp   <= EDGE_W'(shift);
    cfg.pool_pages <= PAGE_W'(pool);
    clear          <= 1'b1;
    tick(1);
    clear <= 1'b0;
    tick(1);
    model.clear();
  endtask

  task automatic pulse_flush();
    flush <= 1'b1;
    tick(1);
    flush <= 1'b0;
    tick(1);
  endtask

  // Drive a request stream and check responses in order; with at_once the first request is
  // valid in the current cycle
  task automatic run_requests(input hash_req_t reqs[$], input int unsigned expect_rsp[$],
                              input int valid_pct, input int rsp_pct, input bit at_once,
                              output longint cycles);
    int sent;
    int got;
    int idle;
    int full_before;
    longint first;
    longint last;
    sent = 0;
    got = 0;
    idle = 0;
    first = -1;
    last = 0;
    full_before = full_pulses;
    fork
      begin : drive
        req_valid <= at_once;
        req       <= reqs[0];
        while (sent < reqs.size()) begin
          tick(1);
          if (req_valid && first < 0) first = cycle;
          if (req_valid && req_ready) begin
            sent++;
            last = cycle;
            idle = 0;
          end else begin
            idle++;
          end
          if (full_pulses != full_before || idle > STALL_LIMIT) break;
          if (!req_valid || req_ready) begin
            if (sent < reqs.size() && ($urandom_range(99) < valid_pct)) begin
              req_valid <= 1'b1;
              req       <= reqs[sent];
            end else begin
              req_valid <= 1'b0;
            end
          end
        end
        req_valid <= 1'b0;
      end
      begin : collect
        int wait_cycles;
        wait_cycles = 0;
        rsp_ready <= ($urandom_range(99) < rsp_pct);
        while (got < expect_rsp.size() && wait_cycles < STALL_LIMIT) begin
          tick(1);
          wait_cycles++;
          if (rsp_valid && rsp_ready) begin
            check(rsp_data == COUNT_W'(expect_rsp[got]), $sformatf(
                  "response %0d: got %0d, expected %0d", got, rsp_data, expect_rsp[got]));
            got++;
            wait_cycles = 0;
          end
          rsp_ready <= ($urandom_range(99) < rsp_pct);
        end
        rsp_ready <= 1'b1;
        check(got == expect_rsp.size(), $sformatf(
              "responses: got %0d of %0d", got, expect_rsp.size()));
      end
    join
    tick(8);
    check(!rsp_valid, "extra response after the stream");
    cycles = last - first + 1;
  endtask

  // Insert a point stream through the count pass; returns 0 if the model filled up
  task automatic count_pass(input voxel_key_t keys[$], input int valid_pct, input int rsp_pct,
                            input bit at_once, output bit model_full, output longint cycles);
    hash_req_t   reqs        [$];
    int unsigned ranks       [$];
    int unsigned rank;
    int          full_before;
    model_full  = 0;
    full_before = full_pulses;
    foreach (keys[i]) begin
      reqs.push_back('{op: HOP_INSERT, key: keys[i]});
      if (!model_full) begin
        if (model.insert(keys[i], rank)) ranks.push_back(rank);
        else model_full = 1;
      end
    end
    run_requests(reqs, ranks, valid_pct, rsp_pct, at_once, cycles);
    check((full_pulses - full_before) == int'(model_full), $sformatf(
          "TABLE_FULL pulses %0d, model full %0d", full_pulses - full_before, model_full));
    if (!model_full) begin
      check(occupancy == OCCUPANCY_W'(model.voxels), $sformatf(
            "occupancy %0d, expected %0d", occupancy, model.voxels));
      check(stash_high == 5'(model.stash_used), $sformatf(
            "stash high %0d, expected %0d", stash_high, model.stash_used));
    end
  endtask

  // Compare every bucket entry and stash entry with the model
  task automatic check_table(bit with_base);
    int mismatches;
    mismatches = 0;
    while (!u_dut.ins_idle) tick(1);
    snap <= 1'b1;
    tick(1);
    snap <= 1'b0;
    tick(1);
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      int bank;
      int choice;
      int row;
      tb_bucket_t data;
      bank = b / 1024;
      choice = (b / 512) % 2;
      row = b % 512;
      data = ram_copy[bank*8+choice*4+row%4][row/4];
      for (int w = 0; w < NUM_WAYS; w++) begin
        bit valid;
        valid = u_dut.written_r[b] && data[w].valid;
        if (valid != model.buckets[b][w].valid ||
            (valid && (data[w].key != model.buckets[b][w].key ||
                       data[w].count != COUNT_W'(model.buckets[b][w].count) ||
                       (with_base && data[w].base != PAGE_W'(model.buckets[b][w].base))))) begin
          if (mismatches < 10) begin
            $error(
                "bucket %0d way %0d: valid %0d key %h count %0d base %0d, expected %0d %h %0d %0d",
                b, w, valid, data[w].key, data[w].count, data[w].base, model.buckets[b][w].valid,
                model.buckets[b][w].key, model.buckets[b][w].count, model.buckets[b][w].base);
          end
          mismatches++;
        end
      end
    end
    for (int s = 0; s < NUM_STASH; s++) begin
      hash_entry_t entry;
      entry = u_dut.stash[s];
      if (entry.valid != model.stash[s].valid ||
          (entry.valid && (entry.key != model.stash[s].key ||
                           entry.count != COUNT_W'(model.stash[s].count) ||
                           (with_base && entry.base != PAGE_W'(model.stash[s].base))))) begin
        $error("stash %0d: valid %0d key %h count %0d base %0d, expected %0d %h %0d %0d", s,
               entry.valid, entry.key, entry.count, entry.base, model.stash[s].valid,
               model.stash[s].key, model.stash[s].count, model.stash[s].base);
        mismatches++;
      end
    end
    check(mismatches == 0, $sformatf("table: %0d entries differ from the model", mismatches));
  endtask

  // Allocation walk
  task automatic run_walk();
    int unsigned total;
    int waited;
    total = model.walk();
    walk_start <= 1'b1;
    tick(1);
    walk_start <= 1'b0;
    waited = 0;
    while (!walk_done && waited < 20_000) begin
      tick(1);
      waited++;
    end
    check(walk_done, "walk did not finish");
    check(walk_pages == (PAGE_W + 1)'(total), $sformatf(
          "walk pages %0d, expected %0d", walk_pages, total));
    check(walk_overflow == (total > cfg.pool_pages), $sformatf(
          "walk overflow %0d with %0d pages and pool %0d", walk_overflow, total, cfg.pool_pages));
    tick(2);
  endtask

  // Placement lookups of every voxel in random order
  task automatic place_pass(input voxel_key_t keys[$]);
    hash_req_t   reqs   [$];
    int unsigned bases  [$];
    int unsigned base;
    int unsigned count;
    longint      cycles;
    keys.shuffle();
    foreach (keys[i]) begin
      void'(model.lookup(keys[i], base, count));
      reqs.push_back('{op: HOP_PLACE, key: keys[i]});
      bases.push_back(base);
    end
    run_requests(reqs, bases, 90, 80, 0, cycles);
  endtask

  // Attention job: queries in, records and page beats checked
  task automatic attn_pass(input query_t queries[$], input int unsigned shift, input int exp_pct,
                           input int page_pct, input int dist_latency, output longint cycles);
    exp_query_t want_exp    [$];
    page_pair_t want_page   [$];
    voxel_key_t voxels      [$];
    longint     done_at     [$];
    int         sent;
    int         got_exp;
    int         got_page;
    int         outstanding;
    int         idle;
    longint     first;
    longint     last;
    ref_group_t group;

    // Expected records and beats
    foreach (queries[j])
      voxels.push_back(quantize(queries[j].x, queries[j].y, queries[j].z, shift));
    foreach (queries[j]) begin
      exp_query_t record;
      record.query = queries[j];
      record.group_first = (j == 0) || (voxels[j] != voxels[j-1]);
      record.group_last = (j == queries.size() - 1) || (voxels[j+1] != voxels[j]);
      if (record.group_first) begin
        group = model.expand(voxels[j]);
        for (int p = 0; p < group.pages.size(); p += 2) begin
          page_pair_t beat;
          beat = '0;
          for (int e = 0; e < 2 && p + e < group.pages.size(); e++) begin
            beat.valid[e] = 1'b1;
            beat.ent[e].off = OFFSET_W'(group.pages[p+e].off);
            beat.ent[e].page = PAGE_W'(group.pages[p+e].page);
            beat.ent[e].page_count = PAGE_CNT_W'(group.pages[p+e].page_count);
            beat.ent[e].use_count = PAGE_CNT_W'(group.pages[p+e].use_count);
          end
          beat.last = (p + 2 >= group.pages.size());
          want_page.push_back(beat);
        end
      end
      record.n_pages = GROUP_PAGES_W'(group.n_pages);
      record.capped  = group.capped;
      want_exp.push_back(record);
    end

    cfg.opcode   <= OP_ATTN;
    cfg.count    <= 16'(queries.size());
    cfg.edge_exp <= EDGE_W'(shift);
    attn_start   <= 1'b1;
    tick(1);
    attn_start <= 1'b0;

    sent = 0;
    got_exp = 0;
    got_page = 0;
    outstanding = 0;
    idle = 0;
    first = cycle;
    last = cycle;
    query_valid <= 1'b0;
    while ((got_exp < want_exp.size() || got_page < want_page.size()) && idle < STALL_LIMIT) begin
      tick(1);
      idle++;

      // Query source
      if (query_valid && query_ready) sent++;
      if (!query_valid || query_ready) begin
        if (sent < queries.size()) begin
          query_valid <= 1'b1;
          query       <= queries[sent];
        end else begin
          query_valid <= 1'b0;
        end
      end

      // Records
      if (exp_valid && exp_ready) begin
        check(got_exp < want_exp.size(), "extra expansion record");
        if (got_exp < want_exp.size()) begin
          check(exp == want_exp[got_exp], $sformatf(
                "record %0d: got q%0d first %0d last %0d pages %0d capped %0d, expected q%0d first %0d last %0d pages %0d capped %0d",
                got_exp,
                exp.query.qidx,
                exp.group_first,
                exp.group_last,
                exp.n_pages,
                exp.capped,
                want_exp[got_exp].query.qidx,
                want_exp[got_exp].group_first,
                want_exp[got_exp].group_last,
                want_exp[got_exp].n_pages,
                want_exp[got_exp].capped
                ));
        end
        if (verbose) $display("[%0d] record %0d", cycle, got_exp);
        got_exp++;
        outstanding++;
        done_at.push_back(cycle + dist_latency);
        last = cycle;
        idle = 0;
      end

      // Page beats
      if (page_valid && page_ready) begin
        check(got_page < want_page.size(), "extra page beat");
        if (got_page < want_page.size()) begin
          page_pair_t seen;
          seen = page;
          for (int e = 0; e < 2; e++) if (!seen.valid[e]) seen.ent[e] = '0;
          check(seen == want_page[got_page], $sformatf(
                "page beat %0d: got %h, expected %h", got_page, page, want_page[got_page]));
        end
        got_page++;
        last = cycle;
        idle = 0;
      end

      // Distance lanes finish each query after a latency, one a cycle
      check(outstanding <= LOOKAHEAD, $sformatf(
            "%0d queries ahead of the distance lanes", outstanding));
      if (outstanding > most_ahead) most_ahead = outstanding;
      dist_done <= 1'b0;
      if (done_at.size() > 0 && done_at[0] <= cycle) begin
        void'(done_at.pop_front());
        dist_done <= 1'b1;
        outstanding--;
      end
      exp_ready  <= ($urandom_range(99) < exp_pct);
      page_ready <= ($urandom_range(99) < page_pct);
    end
    dist_done   <= 1'b0;
    query_valid <= 1'b0;
    check(got_exp == want_exp.size() && got_page == want_page.size(), $sformatf(
          "attention: %0d of %0d records, %0d of %0d beats",
          got_exp,
          want_exp.size(),
          got_page,
          want_page.size()
          ));
    tick(10);
    check(!exp_valid && !page_valid, "output after the last record");
    cycles = last - first;
  endtask

  // Drive traffic without checks, then end it with a flush or a reset
  task automatic abandon_build(input voxel_key_t keys[$], input int run_cycles, input bit by_reset);
    int next;
    next = 0;
    start_build(0, 1000);
    req_valid <= 1'b1;
    req       <= '{op: HOP_INSERT, key: keys[0]};
    for (int i = 0; i < run_cycles; i++) begin
      tick(1);
      if (req_ready) begin
        next++;
        req <= '{op: HOP_INSERT, key: keys[next%keys.size()]};
      end
      rsp_ready <= 1'($urandom_range(1));
    end
    req_valid <= 1'b0;
    rsp_ready <= 1'b1;
    if (by_reset) reset_release();
    else pulse_flush();
  endtask

  task automatic abandon_attn(input query_t queries[$], input int run_cycles, input bit by_reset);
    int next;
    next = 0;
    cfg.count  <= 16'(queries.size());
    attn_start <= 1'b1;
    tick(1);
    attn_start  <= 1'b0;
    query_valid <= 1'b1;
    query       <= queries[0];
    for (int i = 0; i < run_cycles; i++) begin
      tick(1);
      if (query_ready) begin
        next++;
        query <= queries[next%queries.size()];
      end
      exp_ready  <= 1'($urandom_range(1));
      page_ready <= 1'($urandom_range(1));
      dist_done  <= 1'($urandom_range(1));
    end
    query_valid <= 1'b0;
    dist_done   <= 1'b0;
    exp_ready   <= 1'b1;
    page_ready  <= 1'b1;
    if (by_reset) reset_release();
    else pulse_flush();
  endtask

  // Scene helpers
  function automatic query_t make_query(int index, int x, int y, int z);
    query_t q;
    q.qidx = query_idx_t'(index);
    q.x = coord_t'(x);
    q.y = coord_t'(y);
    q.z = coord_t'(z);
    return q;
  endfunction

  function automatic void distinct_voxels(input voxel_key_t keys[$], output voxel_key_t out[$]);
    bit seen[voxel_key_t];
    out.delete();
    foreach (keys[i]) begin
      if (!seen.exists(keys[i])) begin
        seen[keys[i]] = 1;
        out.push_back(keys[i]);
      end
    end
  endfunction

  // Table check, walk, base check and placement after a count pass
  task automatic finish_build(input string name, input voxel_key_t keys[$]);
    voxel_key_t uniq[$];
    check_table(0);
    run_walk();
    check_table(1);
    distinct_voxels(keys, uniq);
    place_pass(uniq);
    $display("[%0d] build %s: %0d voxels, %0d pages, %0d stash, errors %0d", cycle, name,
             model.voxels, model.total_pages, model.stash_used, errors);
  endtask

  // Full build: count pass, table check, walk, base check, placement
  task automatic build_and_check(input string name, input voxel_key_t keys[$],
                                 input int unsigned shift, input int unsigned pool,
                                 input int valid_pct, input int rsp_pct, output longint cycles);
    bit model_full;
    $display("[%0d] build %s: %0d points", cycle, name, keys.size());
    start_build(shift, pool);
    count_pass(keys, valid_pct, rsp_pct, 0, model_full, cycles);
    check(!model_full, {name, ": model table full"});
    finish_build(name, keys);
  endtask

  // Build straight out of reset: the first insert is valid in the first cycle after it, with
  // no clear, because reset leaves the table empty
  task automatic build_from_reset(input string name, input voxel_key_t keys[$]);
    bit     model_full;
    longint cycles;
    $display("[%0d] build %s: %0d points, first insert in the first cycle after reset", cycle,
             name, keys.size());
    cfg.opcode     <= OP_BUILD;
    cfg.edge_exp   <= '0;
    cfg.pool_pages <= PAGE_W'(20000);
    model.clear();
    count_pass(keys, 100, 100, 1, model_full, cycles);
    check(!model_full, {name, ": model table full"});
    finish_build(name, keys);
  endtask

  // Keys that share one bank and both buckets
  // Keys of one bucket pair: (x, y, 0) with y and z changed by a vector that both row maps
  // send to zero, kept where the bank is unchanged
  function automatic void same_pair_keys(int x, int y, int n, output voxel_key_t keys[$]);
    logic       [17:0] pivot_rows [18];
    logic       [31:0] pivot_combo[18];
    bit                pivot_used [18];
    logic       [31:0] kernel     [$];
    voxel_key_t        base;

    // Reduce the row images of the 32 y and z bits
    foreach (pivot_used[b]) pivot_used[b] = 0;
    for (int j = 0; j < 32; j++) begin
      voxel_key_t unit;
      logic [17:0] rows;
      logic [31:0] combo;
      bit placed;
      unit = '0;
      if (j < 16) unit.y[j] = 1'b1;
      else unit.z[j-16] = 1'b1;
      rows = {9'(key_row(unit, 1)), 9'(key_row(unit, 0))};
      combo = 32'(1) << j;
      placed = 0;
      for (int b = 17; b >= 0 && !placed; b--) begin
        if (rows[b]) begin
          if (pivot_used[b]) begin
            rows ^= pivot_rows[b];
            combo ^= pivot_combo[b];
          end else begin
            pivot_used[b] = 1;
            pivot_rows[b] = rows;
            pivot_combo[b] = combo;
            placed = 1;
          end
        end
      end
      if (!placed) kernel.push_back(combo);
    end

    // Walk the kernel's combinations
    base = make_key(x, y, 0);
    keys.delete();
    for (int m = 0; m < (1 << kernel.size()) && keys.size() < n; m++) begin
      logic [31:0] change;
      voxel_key_t key;
      change = '0;
      foreach (kernel[i]) if (m[i]) change ^= kernel[i];
      key = base;
      key.y ^= change[15:0];
      key.z ^= change[31:16];
      if (key_bank(key) == key_bank(base)) keys.push_back(key);
    end
    if (keys.size() != n) $fatal(1, "same_pair_keys: found %0d of %0d keys", keys.size(), n);
    foreach (keys[i]) begin
      if (key_bucket(keys[i], 0) != key_bucket(base, 0) ||
          key_bucket(keys[i], 1) != key_bucket(base, 1)) begin
        $fatal(1, "same_pair_keys: key %0d left the bucket pair", i);
      end
    end
  endfunction

  // Tests
  voxel_key_t scene     [$];
  voxel_key_t pair_keys [$];
  query_t     query_list[$];
  longint     elapsed;
  bit         filled;
  int         seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    process::self().srandom(seed);
    model = new();
    errors = 0;
    checks = 0;
    cycle = 0;
    full_pulses = 0;
    stall_cycles = 0;
    capped_events = 0;
    most_ahead = 0;
    cfg = '0;
    flush = 1'b0;
    clear = 1'b0;
    attn_start = 1'b0;
    req_valid = 1'b0;
    req = '0;
    rsp_ready = 1'b1;
    walk_start = 1'b0;
    query_valid = 1'b0;
    query = '0;
    exp_ready = 1'b1;
    page_ready = 1'b1;
    dist_done = 1'b0;
    snap = 1'b0;
    $display("tb_ty_hash: seed %0d", seed);
    reset_unit();

    // One voxel repeated
    scene.delete();
    repeat (300) scene.push_back(make_key(3, -7, 11));
    build_and_check("one voxel", scene, 0, 1000, 100, 70, elapsed);

    // Alternating buckets in one bank, same and different memories
    begin
      voxel_key_t a;
      voxel_key_t b;
      voxel_key_t c;
      a = make_key(2, 4, 1);
      b = make_key(2, 4, 1 + 4 * 3);
      c = make_key(6, 8, 100);
      scene.delete();
      for (int i = 0; i < 200; i++) begin
        scene.push_back(a);
        scene.push_back(b);
        if (i % 3 == 0) scene.push_back(c);
      end
      build_and_check("alternating", scene, 0, 1000, 100, 100, elapsed);
    end

    // Many new scene for one bucket pair, back to back, into the stash
    same_pair_keys(5, 9, 24, pair_keys);
    scene = pair_keys;
    foreach (pair_keys[i]) scene.push_back(pair_keys[i]);
    for (int i = 0; i < 24; i++) scene.push_back(pair_keys[$urandom_range(23)]);
    build_and_check("bucket pair and stash", scene, 0, 1000, 100, 100, elapsed);

    // New stash keys twice each, back to back, after their bucket pair fills
    same_pair_keys(-6, 21, 10, pair_keys);
    scene.delete();
    for (int i = 0; i < 8; i++) scene.push_back(pair_keys[i]);
    for (int i = 8; i < 10; i++) repeat (2) scene.push_back(pair_keys[i]);
    build_and_check("stash pairs", scene, 0, 1000, 100, 100, elapsed);

    // Each voxel twice, back to back, so an update meets its entry's drain
    scene.delete();
    for (int i = 0; i < 600; i++) begin
      voxel_key_t key;
      key = make_key($urandom_range(400) - 200, $urandom_range(400) - 200, $urandom_range(20));
      repeat (2) scene.push_back(key);
    end
    build_and_check("voxel pairs", scene, 0, 2000, 100, 100, elapsed);
    query_list.delete();
    foreach (pair_keys[i]) begin
      query_list.push_back(make_query(i, pair_keys[i].x, pair_keys[i].y, pair_keys[i].z));
    end
    attn_pass(query_list, 0, 80, 80, 12, elapsed);
    $display("[%0d] stash expansion done, errors %0d", cycle, errors);

    // Overflow to TABLE_FULL, then a flush and a new build
    same_pair_keys(7, 1, 26, scene);
    $display("[%0d] build table full: %0d points", cycle, scene.size());
    start_build(0, 1000);
    count_pass(scene, 100, 100, 0, filled, elapsed);
    check(filled, "table full: the model did not fill");
    pulse_flush();

    // Flush and reset in mid-build, each followed by a checked build
    same_pair_keys(3, 3, 30, scene);
    abandon_build(scene, 45, 0);
    scene.delete();
    for (int i = 0; i < 400; i++) begin
      scene.push_back(make_key($urandom_range(20), $urandom_range(20), 1));
    end
    build_and_check("after flush", scene, 0, 1000, 100, 100, elapsed);
    abandon_build(scene, 33, 1);
    build_and_check("after reset", scene, 0, 1000, 90, 90, elapsed);
    abandon_build(scene, 52, 1);
    build_from_reset("insert at reset release", scene);

    // Random scene: ground plane, boxes and dense clusters
    scene.delete();
    for (int i = 0; i < 2500; i++) begin
      scene.push_back(
          quantize($urandom_range(800) - 400, $urandom_range(800) - 400, $urandom_range(6) - 3, 2));
    end
    for (int i = 0; i < 600; i++) begin
      scene.push_back(quantize(
                      100 + $urandom_range(40), -60 + $urandom_range(40), $urandom_range(60), 2));
    end
    for (int i = 0; i < 400; i++) begin
      scene.push_back(quantize(-20 + $urandom_range(7), 30 + $urandom_range(7), $urandom_range(7), 2
                      ));
    end
    scene.shuffle();
    build_and_check("random rate", scene, 2, 20000, 100, 100, elapsed);
    $display("[%0d] insert rate, random stream: %0d inserts in %0d cycles, %.3f a cycle", cycle,
             scene.size(), elapsed, real'(scene.size()) / real'(elapsed));
    check(elapsed == longint'(scene.size()), "random stream: fewer than one insert a cycle");

    // Same scene with gaps and response backpressure
    build_and_check("random backpressure", scene, 2, 20000, 70, 60, elapsed);

    // Expansion of random query_list, with reuse runs
    query_list.delete();
    for (int i = 0; i < 300; i++) begin
      int x;
      int y;
      int z;
      int run;
      x = $urandom_range(800) - 400;
      y = $urandom_range(800) - 400;
      z = $urandom_range(6) - 3;
      if (i % 4 == 1) begin
        x = 100 + $urandom_range(40);
        y = -60 + $urandom_range(40);
        z = $urandom_range(60);
      end
      if (i % 4 == 2) begin
        x = -20 + $urandom_range(7);
        y = 30 + $urandom_range(7);
        z = $urandom_range(7);
      end
      run = $urandom_range(3) + 1;
      for (int k = 0; k < run; k++) query_list.push_back(make_query(query_list.size(), x, y, z));
    end
    attn_pass(query_list, 2, 70, 70, 30, elapsed);
    $display("[%0d] random expansion: %0d queries, capped events %0d, errors %0d", cycle,
             query_list.size(), capped_events, errors);

    // All points in one bank: a diagonal line of voxels in random order
    scene.delete();
    for (int i = 0; i < 3000; i++) begin
      int step;
      step = $urandom_range(1999) - 1000;
      scene.push_back(make_key(5 + step, 9 - step, 0));
    end
    build_and_check("single bank", scene, 0, 20000, 100, 100, elapsed);
    $display("[%0d] insert rate, single-bank stream: %0d inserts in %0d cycles, %.3f a cycle",
             cycle, scene.size(), elapsed, real'(scene.size()) / real'(elapsed));
    check(elapsed == longint'(scene.size()), "single-bank stream: fewer than one insert a cycle");

    // A vertical line of new voxels in order, every key to table 0 of an empty pair
    scene.delete();
    for (int z = 0; z < 1024; z++) scene.push_back(make_key(0, 0, z));
    build_and_check("vertical line", scene, 0, 20000, 100, 100, elapsed);
    $display("[%0d] insert rate, vertical line in order: %0d inserts in %0d cycles, %.3f a cycle",
             cycle, scene.size(), elapsed, real'(scene.size()) / real'(elapsed));
    check(elapsed == longint'(scene.size()), "vertical line: fewer than one insert a cycle");

    // Random distinct voxels over the whole grid
    scene.delete();
    for (int i = 0; i < 9000; i++) begin
      scene.push_back(make_key($urandom_range(65535) - 32768, $urandom_range(65535) - 32768,
                               $urandom_range(65535) - 32768));
    end
    distinct_voxels(scene, pair_keys);
    scene = pair_keys;
    build_and_check("random distinct", scene, 0, 20000, 100, 100, elapsed);
    $display("[%0d] insert rate, random distinct voxels: %0d inserts in %0d cycles, %.3f a cycle",
             cycle, scene.size(), elapsed, real'(scene.size()) / real'(elapsed));
    check(elapsed == longint'(scene.size()), "random distinct voxels: fewer than one insert a cycle");

    // One bank in order: a diagonal line, measured only
    scene.delete();
    for (int i = 0; i < 2000; i++) scene.push_back(make_key(i, -i, 0));
    build_and_check("diagonal in order", scene, 0, 20000, 100, 100, elapsed);
    $display("[%0d] insert rate, diagonal line in order: %0d inserts in %0d cycles, %.3f a cycle",
             cycle, scene.size(), elapsed, real'(scene.size()) / real'(elapsed));

    // Voxels of 65,535 and 65,529 points need 8,192 pages each, in a way and in the stash
    scene.delete();
    repeat (65535) scene.push_back(make_key(-4, 17, 2));
    $display("[%0d] build one voxel of 65,535 points", cycle);
    start_build(0, 1);
    count_pass(scene, 100, 100, 0, filled, elapsed);
    check(!filled, "large voxel: model table full");
    run_walk();
    check(walk_pages == (PAGE_W + 1)'(8192), $sformatf("large voxel: %0d pages", walk_pages));
    check(walk_overflow, "large voxel: a pool of one page did not overflow");
    cfg.pool_pages <= PAGE_W'(8192);
    tick(1);
    run_walk();
    check(!walk_overflow, "large voxel: a pool of 8,192 pages overflowed");
    same_pair_keys(11, -5, 9, pair_keys);
    scene.delete();
    for (int i = 0; i < 8; i++) scene.push_back(pair_keys[i]);
    repeat (65529) scene.push_back(pair_keys[8]);
    $display("[%0d] build a stash voxel of 65,529 points", cycle);
    start_build(0, 8199);
    count_pass(scene, 100, 100, 0, filled, elapsed);
    check(model.stash_used == 1, "large stash voxel: the voxel is not in the stash");
    run_walk();
    check(walk_pages == (PAGE_W + 1)'(8200), $sformatf("large stash voxel: %0d pages", walk_pages));
    check(walk_overflow, "large stash voxel: a pool one page short did not overflow");

    // Grid edges and capped groups
    scene.delete();
    for (int dx = -1; dx <= 1; dx++) begin
      for (int dy = -1; dy <= 1; dy++) begin
        for (int dz = -1; dz <= 1; dz++) begin
          repeat (12) scene.push_back(make_key(dx, dy, dz));
          repeat (2) scene.push_back(make_key(32767 + (dx > 0 ? -2 : dx), -32768 + dy + 1, dz));
          repeat (3)
          scene.push_back(make_key(
                          -32768 + dx + 1, 32767 + (dy > 0 ? -2 : dy), 32767 + (dz > 0 ? -2 : dz)));
        end
      end
    end
    repeat (40) scene.push_back(make_key(0, 0, 0));
    repeat (70) scene.push_back(make_key(1, 0, 0));
    scene.shuffle();
    build_and_check("edges and caps", scene, 0, 1000, 100, 100, elapsed);
    query_list.delete();
    query_list.push_back(make_query(0, 0, 0, 0));
    query_list.push_back(make_query(1, 0, 0, 0));
    query_list.push_back(make_query(2, 1, 1, 1));
    query_list.push_back(make_query(3, -1, 0, 1));
    query_list.push_back(make_query(4, 32767, -32768, 0));
    query_list.push_back(make_query(5, 32767, -32768, 0));
    query_list.push_back(make_query(6, 32766, -32767, 1));
    query_list.push_back(make_query(7, -32768, 32767, 32767));
    query_list.push_back(make_query(8, -32767, 32766, 32766));
    query_list.push_back(make_query(9, -32768, -32768, -32768));
    query_list.push_back(make_query(10, 32767, 32767, 32767));
    query_list.push_back(make_query(11, 2, 0, 0));
    attn_pass(query_list, 0, 60, 60, 20, elapsed);
    $display("[%0d] edge and cap expansion done, capped events %0d, errors %0d", cycle,
             capped_events, errors);

    // A job boundary inside a run of one voxel starts a new group
    query_list.delete();
    for (int i = 0; i < 5; i++) query_list.push_back(make_query(i, 1, 1, 1));
    attn_pass(query_list, 0, 100, 100, 10, elapsed);
    attn_pass(query_list, 0, 100, 100, 10, elapsed);

    // Flush in mid-traffic, then a clean job; the table stays valid
    query_list.delete();
    for (int i = 0; i < 40; i++) query_list.push_back(make_query(i, i % 3, 0, 1));
    abandon_attn(query_list, 37, 0);
    attn_pass(query_list, 0, 80, 80, 10, elapsed);
    $display("[%0d] attention flush pass done, errors %0d", cycle, errors);

    // Slow distance lanes hold the expansion at its lookahead limit
    query_list.delete();
    for (int i = 0; i < 60; i++) query_list.push_back(make_query(i, i / 20, 0, 0));
    attn_pass(query_list, 0, 100, 100, 80, elapsed);
    $display("[%0d] lookahead pass done, lookahead reached %0d, errors %0d", cycle, most_ahead,
             errors);

    // Reset in mid-attention empties the table; a job starts in the first cycle after it
    abandon_attn(query_list, 41, 1);
    model.clear();
    attn_pass(query_list, 0, 80, 80, 10, elapsed);
    $display("[%0d] attention after reset done, errors %0d", cycle, errors);

    // Pool overflow: one page short, then exactly enough
    scene.delete();
    for (int i = 0; i < 200; i++) begin
      scene.push_back(make_key($urandom_range(30), $urandom_range(30), 0));
    end
    start_build(0, 0);
    count_pass(scene, 100, 100, 0, filled, elapsed);
    cfg.pool_pages <= PAGE_W'(model.walk() - 1);
    tick(1);
    run_walk();
    check(walk_overflow, "pool one page short did not overflow");
    start_build(0, 0);
    count_pass(scene, 100, 100, 0, filled, elapsed);
    cfg.pool_pages <= PAGE_W'(model.walk());
    tick(1);
    run_walk();
    check(!walk_overflow, "pool of exactly the pages overflowed");

    // Expansion rate: every query a new group of 27 single-page voxels
    scene.delete();
    for (int x = 0; x < 10; x++) begin
      for (int y = 0; y < 10; y++) for (int z = 0; z < 10; z++) scene.push_back(make_key(x, y, z));
    end
    build_and_check("dense grid", scene, 0, 2000, 100, 100, elapsed);
    query_list.delete();
    for (int z = 1; z < 9; z++) begin
      for (int y = 1; y < 9; y++) begin
        for (int x = 1; x < 9; x++) query_list.push_back(make_query(query_list.size(), x, y, z));
      end
    end
    attn_pass(query_list, 0, 100, 100, 4, elapsed);
    $display(
        "[%0d] expansion rate, new group every query: %0d queries in %0d cycles, %.2f cycles a query",
        cycle, query_list.size(), elapsed, real'(elapsed) / real'(query_list.size()));
    check(real'(elapsed) / real'(query_list.size()) <= 16.0,
          "expansion slower than 16 cycles a query");

    $display("tb_ty_hash: %0d checks, %0d errors, %0d stall cycles, lookahead reached %0d", checks,
             errors, stall_cycles, most_ahead);
    check(most_ahead == LOOKAHEAD, "lookahead limit never reached");
    if (errors != 0) $error("tb_ty_hash: FAILED");
    else $display("tb_ty_hash: PASSED");
    $finish;
  end

endmodule
