// Paged KV cache unit testbench

module tb_kvc;
  import ty_pta_pkg::*;

  localparam int unsigned PAGES = 512;
  localparam int unsigned GRID = 8;
  localparam int unsigned MAX_GROUPS = 1024;
  localparam int unsigned MAX_QUERIES = 2048;
  localparam int unsigned WINDOW = 90;
  localparam longint unsigned WATCHDOG = 40000;
  localparam logic [AXI_ADDR_W-1:0] KV_BASE = 40'h12_3400_0000;
  localparam logic [AXI_ADDR_W-1:0] COORD_BASE = 40'h05_0000_0040;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Ports of the unit
  logic       flush = 1'b0;
  logic       start = 1'b0;
  job_cfg_t   cfg;
  logic       exp_valid = 1'b0;
  logic       exp_ready;
  exp_query_t exp_q;
  logic       page_valid = 1'b0;
  logic       page_ready;
  page_pair_t page;
  logic       fill_req_valid;
  logic       fill_req_ready = 1'b0;
  rd_req_t    fill_req;
  logic       fill_beat_valid = 1'b0;
  rd_beat_t   fill_beat;
  logic       cand_valid;
  logic       cand_ready = 1'b0;
  cand_blk_t  cand;
  logic       sel_valid = 1'b0;
  logic       sel_ready;
  sel_t       sel;
  logic       k_valid;
  logic       k_ready = 1'b0;
  kv_beat_t   k_beat;
  logic       vreq_valid = 1'b0;
  logic       vreq_ready;
  query_idx_t vreq_qidx;
  logic       v_valid;
  logic       v_ready = 1'b0;
  kv_beat_t   v_beat;
  logic       evt_page_fetch;
  logic       evt_coord_fetch;

  ty_kvc u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (flush),
      .i_start          (start),
      .i_cfg            (cfg),
      .i_exp_valid      (exp_valid),
      .o_exp_ready      (exp_ready),
      .i_exp            (exp_q),
      .i_page_valid     (page_valid),
      .o_page_ready     (page_ready),
      .i_page           (page),
      .o_fill_req_valid (fill_req_valid),
      .i_fill_req_ready (fill_req_ready),
      .o_fill_req       (fill_req),
      .i_fill_beat_valid(fill_beat_valid),
      .i_fill_beat      (fill_beat),
      .o_cand_valid     (cand_valid),
      .i_cand_ready     (cand_ready),
      .o_cand           (cand),
      .i_sel_valid      (sel_valid),
      .o_sel_ready      (sel_ready),
      .i_sel            (sel),
      .o_k_valid        (k_valid),
      .i_k_ready        (k_ready),
      .o_k              (k_beat),
      .i_vreq_valid     (vreq_valid),
      .o_vreq_ready     (vreq_ready),
      .i_vreq_qidx      (vreq_qidx),
      .o_v_valid        (v_valid),
      .i_v_ready        (v_ready),
      .o_v              (v_beat),
      .o_evt_page_fetch (evt_page_fetch),
      .o_evt_coord_fetch(evt_coord_fetch)
  );

  // Memory contents change with the job, so a stale page shows up as bad data
  int unsigned job;
  int unsigned page_count[PAGES];

  function automatic int unsigned mix(int unsigned a, int unsigned b, int unsigned c,
                                      int unsigned d);
    int unsigned h;
    h = a * 32'h9E37_79B1 ^ b * 32'h85EB_CA77 ^ c * 32'hC2B2_AE3D ^ d * 32'h27D4_EB2F;
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    h = h * 32'h297A_2D39;
    return h ^ (h >> 15);
  endfunction

  function automatic logic [63:0] coord_record(int unsigned j, int unsigned p, int unsigned s);
    logic [15:0] x, y, z, idx;
    x   = 16'(mix(j, p, s, 1));
    y   = 16'(mix(j, p, s, 2));
    z   = 16'(mix(j, p, s, 3));
    idx = 16'(p * 8 + s + j);
    if (s >= page_count[p]) return {16'hDEAD, 16'hBEEF, 16'hDEAD, 16'hBEEF};
    return {idx, z, y, x};
  endfunction

  function automatic logic [7:0] kv_byte(int unsigned j, int unsigned p, int unsigned s,
                                         int unsigned b);
    return 8'(mix(j + 7, p, s, b));
  endfunction

  function automatic logic [511:0] k_row(int unsigned p, int unsigned s, bit value);
    logic [511:0] row;
    for (int b = 0; b < 64; b++) row[8*b+:8] = kv_byte(job, p, s, b + (value ? 64 : 0));
    return row;
  endfunction

  // Test knobs, set for each job
  bit              quiet;
  int unsigned     stale_beats;
  longint unsigned done_cycle     [          $];
  bit              fast;
  longint unsigned start_cycle;
  bit              morton;
  int unsigned     sel_limit;

  // Scene: groups drawn from a window that slides over more pages than slots
  int unsigned     n_groups;
  int unsigned     n_queries;
  int unsigned     g_pages        [ MAX_GROUPS];
  bit              g_capped       [ MAX_GROUPS];
  int unsigned     g_page         [ MAX_GROUPS] [MAX_GROUP_PAGES];
  int unsigned     g_use          [ MAX_GROUPS] [MAX_GROUP_PAGES];
  int unsigned     g_off          [ MAX_GROUPS] [MAX_GROUP_PAGES];
  int unsigned     q_group        [MAX_QUERIES];
  bit              q_first        [MAX_QUERIES];
  bit              q_last         [MAX_QUERIES];
  query_t          q_rec          [MAX_QUERIES];
  bit              touched        [      PAGES];
  int unsigned     distinct_pages;

  function automatic int unsigned morton_code(int unsigned x, int unsigned y, int unsigned z);
    int unsigned code;
    code = 0;
    for (int b = 0; b < 3; b++) begin
      code |= ((x >> b) & 1) << (3 * b);
      code |= ((y >> b) & 1) << (3 * b + 1);
      code |= ((z >> b) & 1) << (3 * b + 2);
    end
    return code;
  endfunction

  // Scene: one query a voxel inside a grid of single-page voxels, in Morton order
  task automatic make_morton_scene(int unsigned queries);
    int unsigned order[$];
    foreach (touched[p]) touched[p] = 1'b0;
    foreach (page_count[p]) page_count[p] = 1 + $urandom % PAGE_POINTS;
    distinct_pages = 0;
    for (int code = 0; code < GRID * GRID * GRID; code++) begin
      for (int v = 0; v < GRID * GRID * GRID; v++) begin
        int unsigned x, y, z;
        x = v % GRID;
        y = (v / GRID) % GRID;
        z = v / (GRID * GRID);
        if (x > 0 && x < GRID - 1 && y > 0 && y < GRID - 1 && z > 0 && z < GRID - 1 && morton_code(
                x, y, z
            ) == code)
          order.push_back(v);
      end
    end
    n_groups  = 0;
    n_queries = 0;
    while (n_queries < queries && n_groups < order.size()) begin
      int unsigned v;
      int unsigned e;
      v = order[n_groups];
      e = 0;
      g_pages[n_groups] = OFFSETS;
      g_capped[n_groups] = 1'b0;
      for (int dz = -1; dz <= 1; dz++) begin
        for (int dy = -1; dy <= 1; dy++) begin
          for (int dx = -1; dx <= 1; dx++) begin
            int unsigned p;
            p = v + dx + GRID * dy + GRID * GRID * dz;
            if (!touched[p]) distinct_pages++;
            touched[p] = 1'b1;
            g_page[n_groups][e] = p;
            g_use[n_groups][e] = page_count[p];
            g_off[n_groups][e] = e;
            e++;
          end
        end
      end
      // Every point of the center voxel is a query of the group
      for (int r = 0; r < int'(page_count[v]) && n_queries < queries; r++) begin
        q_group[n_queries]    = n_groups;
        q_first[n_queries]    = r == 0;
        q_last[n_queries]     = (r == int'(page_count[v]) - 1) || (n_queries == queries - 1);
        q_rec[n_queries].qidx = query_idx_t'(n_queries);
        q_rec[n_queries].x    = coord_t'($urandom);
        q_rec[n_queries].y    = coord_t'($urandom);
        q_rec[n_queries].z    = coord_t'($urandom);
        n_queries++;
      end
      n_groups++;
    end
  endtask

  task automatic make_scene(int unsigned queries);
    int unsigned base;
    int unsigned q;
    int unsigned n;
    int unsigned reps;
    int unsigned pick;
    bit          used [PAGES];
    n_groups       = 0;
    n_queries      = 0;
    base           = 0;
    distinct_pages = 0;
    foreach (touched[p]) touched[p] = 1'b0;
    foreach (page_count[p]) page_count[p] = 1 + $urandom % PAGE_POINTS;
    q = 0;
    while (q < queries) begin
      pick = $urandom % 100;
      if (pick < 5) n = 0;
      else if (pick < 10) n = MAX_GROUP_PAGES;
      else n = 1 + $urandom % 27;
      foreach (used[p]) used[p] = 1'b0;
      g_pages[n_groups]  = n;
      g_capped[n_groups] = ($urandom % 8) == 0;
      for (int e = 0; e < int'(n); e++) begin
        int unsigned p;
        do p = (base + $urandom % WINDOW) % PAGES; while (used[p]);
        used[p] = 1'b1;
        if (!touched[p]) distinct_pages++;
        touched[p] = 1'b1;
        g_page[n_groups][e] = p;
        g_use[n_groups][e] = g_capped[n_groups] ? $urandom % (page_count[p] + 1) : page_count[p];
        g_off[n_groups][e] = $urandom % 27;
      end
      reps = 1 + $urandom % 3;
      for (int r = 0; r < int'(reps) && q < queries; r++) begin
        q_group[q]    = n_groups;
        q_first[q]    = r == 0;
        q_last[q]     = (r == int'(reps) - 1) || (q == queries - 1);
        q_rec[q].qidx = query_idx_t'(q);
        q_rec[q].x    = coord_t'($urandom);
        q_rec[q].y    = coord_t'($urandom);
        q_rec[q].z    = coord_t'($urandom);
        q++;
      end
      n_groups++;
      base = (base + 2 + $urandom % 10) % PAGES;
    end
    n_queries = q;
  endtask

  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned     errors;
  bit              running;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Take no transfer in a reset cycle, because the readies come from flops and can be high there
  logic exp_take;
  logic page_take;
  logic sel_take;
  logic vreq_take;

  assign exp_take  = exp_valid && exp_ready && rst_n;
  assign page_take = page_valid && page_ready && rst_n;
  assign sel_take  = sel_valid && sel_ready && rst_n;
  assign vreq_take = vreq_valid && vreq_ready && rst_n;

  // Expansion stream
  int unsigned exp_next;

  always @(posedge clk) begin
    if (!running) begin
      exp_valid <= 1'b0;
      exp_next  <= 0;
    end else begin
      if (exp_take) exp_next <= exp_next + 1;
      if (!(exp_valid && !exp_take)) begin
        int unsigned q;
        q = exp_take ? exp_next + 1 : exp_next;
        if (q < n_queries && (fast || ($urandom % 4) != 0)) begin
          exp_valid         <= 1'b1;
          exp_q.query       <= q_rec[q];
          exp_q.group_first <= q_first[q];
          exp_q.group_last  <= q_last[q];
          exp_q.n_pages     <= GROUP_PAGES_W'(g_pages[q_group[q]]);
          exp_q.capped      <= g_capped[q_group[q]];
        end else begin
          exp_valid <= 1'b0;
        end
      end
    end
  end

  // Page entries, two a beat, for each group in order
  int unsigned page_group;
  int unsigned page_beat;

  always @(posedge clk) begin
    if (!running) begin
      page_valid <= 1'b0;
      page_group <= 0;
      page_beat  <= 0;
    end else begin
      int unsigned g;
      int unsigned b;
      g = page_group;
      b = page_beat;
      if (page_take) begin
        if (2 * (b + 1) >= g_pages[g]) begin
          g++;
          b = 0;
        end else begin
          b++;
        end
      end
      while (g < n_groups && g_pages[g] == 0) g++;
      page_group <= g;
      page_beat  <= b;
      if (!(page_valid && !page_take)) begin
        if (g < n_groups && (fast || ($urandom % 4) != 0)) begin
          page_valid <= 1'b1;
          for (int i = 0; i < 2; i++) begin
            int unsigned e;
            e = 2 * b + i;
            page.valid[i]          <= e < g_pages[g];
            page.ent[i].off        <= OFFSET_W'(g_off[g][e%MAX_GROUP_PAGES]);
            page.ent[i].page       <= page_t'(g_page[g][e%MAX_GROUP_PAGES]);
            page.ent[i].page_count <= PAGE_CNT_W'(page_count[g_page[g][e%MAX_GROUP_PAGES]]);
            page.ent[i].use_count  <= PAGE_CNT_W'(g_use[g][e%MAX_GROUP_PAGES]);
          end
          page.last <= 2 * (b + 1) >= g_pages[g];
        end else begin
          page_valid <= 1'b0;
        end
      end
    end
  end

  // Memory with random, out-of-order, interleaved read latency
  typedef struct {
    bit              kv;
    int unsigned     job;
    int unsigned     page;
    int unsigned     beats;
    longint unsigned ready;
  } burst_t;

  burst_t      id_queue     [FILL_IDS] [$];
  int unsigned id_beat      [FILL_IDS];
  int unsigned outstanding;
  int unsigned page_reqs;
  int unsigned coord_reqs;
  int unsigned page_events;
  int unsigned coord_events;
  int unsigned long_bursts;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_req_ready  <= 1'b0;
      fill_beat_valid <= 1'b0;
      outstanding     <= 0;
      foreach (id_beat[t]) id_beat[t] = 0;
      foreach (id_queue[t]) id_queue[t].delete();
    end else begin
      int unsigned ready_ids[$];
      fill_req_ready <= fast || ($urandom % 10) < 7;
      if (evt_page_fetch) page_events++;
      if (evt_coord_fetch) coord_events++;

      // Take a request
      if (fill_req_valid && fill_req_ready) begin
        burst_t b;
        longint unsigned offset;
        if (fill_req.addr >= KV_BASE && fill_req.addr < KV_BASE + 1024 * PAGES) begin
          offset = fill_req.addr - KV_BASE;
          b.kv   = 1'b1;
          b.page = int'(offset / 1024);
          if (offset % 1024 != 0) fail($sformatf("page read at %h not on a page", fill_req.addr));
          if (int'(fill_req.len) + 1 != 4 * page_count[b.page])
            fail($sformatf(
                 "page %0d read with %0d beats, holds %0d points",
                 b.page,
                 fill_req.len + 1,
                 page_count[b.page]
                 ));
          page_reqs++;
          if (!fast && ($urandom % 5) == 0) begin
            b.ready = cycle + 500 + $urandom % 2500;
            long_bursts++;
          end else begin
            b.ready = cycle + 2 + $urandom % 60;
          end
        end else if (fill_req.addr >= COORD_BASE && fill_req.addr < COORD_BASE + 64 * PAGES) begin
          offset = fill_req.addr - COORD_BASE;
          b.kv   = 1'b0;
          b.page = int'(offset / 64);
          if (offset % 64 != 0)
            fail($sformatf("coordinate read at %h not on a block", fill_req.addr));
          if (int'(fill_req.len) != (page_count[b.page] > 4 ? 1 : 0))
            fail($sformatf("coordinate read of page %0d with %0d beats", b.page, fill_req.len + 1));
          coord_reqs++;
          b.ready = cycle + 2 + $urandom % 40;
        end else begin
          fail($sformatf("read outside the pages at %h", fill_req.addr));
          b.kv    = 1'b0;
          b.page  = 0;
          b.ready = cycle;
        end
        if ((fill_req.addr & 40'hFFF) + 32 * (fill_req.len + 1) > 4096)
          fail($sformatf("read at %h crosses 4 KiB", fill_req.addr));
        b.beats = int'(fill_req.len) + 1;
        b.job   = job;
        id_queue[fill_req.sub_id].push_back(b);
        outstanding++;
      end

      // Return one beat from a random ready ID
      fill_beat_valid <= 1'b0;
      ready_ids.delete();
      for (int t = 0; t < FILL_IDS; t++) begin
        if (id_queue[t].size() != 0 && id_queue[t][0].ready <= cycle) ready_ids.push_back(t);
      end
      if (ready_ids.size() != 0 && (fast || ($urandom % 8) != 0)) begin
        int unsigned t;
        int unsigned j;
        burst_t      b;
        t = ready_ids[$urandom%ready_ids.size()];
        b = id_queue[t][0];
        j = id_beat[t];
        fill_beat.sub_id <= RD_SUBID_W'(t);
        fill_beat.err    <= 1'b0;
        fill_beat.last   <= j == b.beats - 1;
        if (b.kv) begin
          for (int i = 0; i < 32; i++)
          fill_beat.data[8*i+:8] <= kv_byte(b.job, b.page, j / 4, 32 * (j % 4) + i);
        end else begin
          for (int s = 0; s < 4; s++)
          fill_beat.data[64*s+:64] <= coord_record(b.job, b.page, 4 * j + s);
        end
        fill_beat_valid <= 1'b1;
        if (quiet) stale_beats++;
        if (j == b.beats - 1) begin
          void'(id_queue[t].pop_front());
          id_beat[t] = 0;
          outstanding--;
        end else begin
          id_beat[t] = j + 1;
        end
      end
    end
  end

  // Candidates, checked against memory, then a random selection from them
  typedef struct {
    int unsigned qidx;
    int unsigned n;
    int unsigned page[MAX_K];
    int unsigned pos[MAX_K];
    int unsigned slot[MAX_K];
    int unsigned off[MAX_K];
  } pick_t;

  int unsigned cand_query;
  int unsigned cand_beat;
  int unsigned cand_total;
  pick_t       pool;
  pick_t       sel_queue  [              $];
  pick_t       k_expect   [              $];
  pick_t       v_expect   [              $];
  int unsigned cand_slot  [MAX_GROUP_PAGES];

  always @(posedge clk) begin
    cand_ready <= running && (fast || ($urandom % 10) < 7);
    if (!running) begin
      cand_query <= 0;
      cand_beat  <= 0;
      pool.n = 0;
    end else if (cand_valid && cand_ready) begin
      int unsigned q;
      int unsigned g;
      int unsigned beats;
      q     = cand_query;
      g     = q_group[q];
      beats = g_pages[g] == 0 ? 1 : (g_pages[g] + 1) / 2;
      last_progress <= cycle;
      if (q >= n_queries) fail("candidate beat after the last query");
      if (cand.query != q_rec[q])
        fail($sformatf("candidate beat of query %0d carries query %0d", q, cand.query.qidx));
      if (cand.capped != g_capped[g]) fail($sformatf("query %0d capped flag wrong", q));
      if (cand.first != (cand_beat == 0) || cand.last != (cand_beat == beats - 1))
        fail($sformatf("query %0d beat %0d first/last wrong", q, cand_beat));
      if (cand_beat == 0) pool.n = 0;
      for (int l = 0; l < DIST_LANES; l++) begin
        int unsigned e;
        int unsigned s;
        bit          want;
        e    = 2 * cand_beat + l / 8;
        s    = l % 8;
        want = e < g_pages[g] && s < g_use[g][e%MAX_GROUP_PAGES];
        if (cand.cand[l].valid != want)
          fail($sformatf(
               "query %0d entry %0d position %0d valid is %0b", q, e, s, cand.cand[l].valid));
        if (want) begin
          logic [63:0] rec;
          int unsigned p;
          p   = g_page[g][e];
          rec = coord_record(job, p, s);
          cand_total++;
          if ({cand.cand[l].idx, cand.cand[l].z, cand.cand[l].y, cand.cand[l].x} != rec)
            fail($sformatf("query %0d page %0d position %0d coordinates wrong", q, p, s));
          if (cand.cand[l].pos != PAGE_POS_W'(s) || cand.cand[l].off != OFFSET_W'(g_off[g][e]))
            fail($sformatf("query %0d page %0d position or offset wrong", q, p));
          if (s == 0) cand_slot[e] = cand.cand[l].slot;
          else if (cand.cand[l].slot != SLOT_W'(cand_slot[e]))
            fail($sformatf("query %0d page %0d slot differs between positions", q, p));
          if (pool.n < MAX_K || ($urandom % 4) == 0) begin
            int unsigned at;
            at = pool.n < MAX_K ? pool.n : $urandom % MAX_K;
            pool.page[at] = p;
            pool.pos[at] = s;
            pool.slot[at] = cand.cand[l].slot;
            pool.off[at] = g_off[g][e];
            if (pool.n < MAX_K) pool.n++;
          end
        end
      end
      if (cand_beat == beats - 1) begin
        pick_t pick;
        int unsigned n;
        pick.qidx = q;
        n = ($urandom % 6 == 0) ? 0 : $urandom % (pool.n + 1);
        if (($urandom % 3) == 0) n = pool.n;
        if (sel_limit != 0) n = pool.n < sel_limit ? pool.n : sel_limit;
        // Shuffle, then keep the first n
        for (int i = int'(pool.n) - 1; i > 0; i--) begin
          int unsigned j;
          pick_t tmp;
          j = $urandom % (i + 1);
          tmp = pool;
          pool.page[i] = tmp.page[j];
          pool.page[j] = tmp.page[i];
          pool.pos[i] = tmp.pos[j];
          pool.pos[j] = tmp.pos[i];
          pool.slot[i] = tmp.slot[j];
          pool.slot[j] = tmp.slot[i];
          pool.off[i] = tmp.off[j];
          pool.off[j] = tmp.off[i];
        end
        pick.n = n;
        for (int i = 0; i < MAX_K; i++) begin
          pick.page[i] = pool.page[i];
          pick.pos[i]  = pool.pos[i];
          pick.slot[i] = pool.slot[i];
          pick.off[i]  = pool.off[i];
        end
        sel_queue.push_back(pick);
        cand_query <= q + 1;
        cand_beat  <= 0;
      end else begin
        cand_beat <= cand_beat + 1;
      end
    end
  end

  // Selections in query order
  always @(posedge clk) begin
    if (!running) begin
      sel_valid <= 1'b0;
    end else begin
      if (sel_take) begin
        k_expect.push_back(sel_queue.pop_front());
      end
      if (!(sel_valid && !sel_take)) begin
        if (sel_queue.size() != 0 && (fast || ($urandom % 3) != 0)) begin
          pick_t p;
          p = sel_queue[0];
          sel_valid  <= 1'b1;
          sel.qidx   <= query_idx_t'(p.qidx);
          sel.found  <= CAND_CNT_W'(p.n);
          sel.n_sel  <= SEL_CNT_W'(p.n);
          sel.capped <= 1'b0;
          for (int j = 0; j < MAX_K; j++) begin
            sel.sel[j].key  <= SORT_KEY_W'({$urandom, $urandom});
            sel.sel[j].slot <= j < int'(p.n) ? SLOT_W'(p.slot[j]) : SLOT_W'($urandom);
            sel.sel[j].pos  <= j < int'(p.n) ? PAGE_POS_W'(p.pos[j]) : PAGE_POS_W'($urandom);
            sel.sel[j].off  <= j < int'(p.n) ? OFFSET_W'(p.off[j]) : OFFSET_W'($urandom);
          end
        end else begin
          sel_valid <= 1'b0;
        end
      end
    end
  end

  // Gathered rows, checked against memory
  int unsigned k_next;
  int unsigned v_next;
  int unsigned k_first_beat;
  int unsigned v_first_beat;
  int unsigned v_done;
  int unsigned rows_checked;
  int unsigned vreq_queue[$];

  task automatic check_beat(ref pick_t expect_q[$], input kv_beat_t beat, ref int unsigned next,
                            input bit value, output bit done);
    pick_t p;
    string name;
    name = value ? "V" : "K";
    done = 1'b0;
    if (expect_q.size() == 0) begin
      fail($sformatf("%s beat with no query expected", name));
      return;
    end
    p = expect_q[0];
    if (beat.qidx != query_idx_t'(p.qidx))
      fail($sformatf("%s beat of query %0d, expected %0d", name, beat.qidx, p.qidx));
    if (beat.first != (next == 0))
      fail($sformatf("%s beat of query %0d first flag wrong", name, p.qidx));
    if (p.n != 0 && beat.valid == '0)
      fail($sformatf("%s beat of query %0d carries no row", name, p.qidx));
    for (int i = 0; i < GATHER_POINTS; i++) begin
      if (beat.valid[i]) begin
        if (next >= p.n) begin
          fail($sformatf("%s beat of query %0d has too many rows", name, p.qidx));
        end else begin
          rows_checked++;
          if (beat.row[i] != k_row(p.page[next], p.pos[next], value))
            fail($sformatf(
                 "%s row of query %0d point %0d (page %0d position %0d) wrong",
                 name,
                 p.qidx,
                 next,
                 p.page[next],
                 p.pos[next]
                 ));
          // V beats carry no offsets, because only the K staging keeps them
          if (beat.off[i] != (value ? '0 : OFFSET_W'(p.off[next])))
            fail($sformatf("%s offset of query %0d point %0d wrong", name, p.qidx, next));
          next++;
        end
      end
    end
    if (beat.last != (next == p.n))
      fail($sformatf("%s beat of query %0d last flag wrong", name, p.qidx));
    if (beat.last) begin
      done = 1'b1;
      next = 0;
    end
  endtask

  always @(posedge clk) begin
    k_ready <= running && (fast || ($urandom % 10) < 7);
    v_ready <= running && (fast || ($urandom % 10) < 7);
    if (!running) begin
      k_next = 0;
      v_next = 0;
      vreq_valid <= 1'b0;
    end else begin
      bit done;
      if (k_valid && k_ready) begin
        check_beat(k_expect, k_beat, k_next, 1'b0, done);
        if (done) begin
          vreq_queue.push_back(k_expect[0].qidx);
          v_expect.push_back(k_expect.pop_front());
        end
      end
      if (v_valid && v_ready) begin
        check_beat(v_expect, v_beat, v_next, 1'b1, done);
        if (done) begin
          void'(v_expect.pop_front());
          v_done++;
          done_cycle.push_back(cycle);
          last_progress <= cycle;
        end
      end
      if (vreq_take) void'(vreq_queue.pop_front());
      if (!(vreq_valid && !vreq_take)) begin
        if (vreq_queue.size() != 0 && (fast || ($urandom % 3) != 0)) begin
          vreq_valid <= 1'b1;
          vreq_qidx  <= query_idx_t'(vreq_queue[0]);
        end else begin
          vreq_valid <= 1'b0;
        end
      end
    end
  end

  // Cycles with a fill in flight on a slot that no group pins any more
  int unsigned unpinned_fill_cycles;

  always @(posedge clk) begin
    if (running) begin
      for (int s = 0; s < KVC_SLOTS; s++) begin
        if (u_dut.u_tags.busy_r[s] && u_dut.u_tags.pin_r[s] == 0) begin
          unpinned_fill_cycles++;
          break;
        end
      end
    end
  end

  // Reset and flush checks: no valid output after a reset edge or after a flush, offers in reset
  // that leave nothing behind, a transfer in the first cycle after reset
  bit          rst_seen;
  bit          check_first;
  int unsigned first_transfers;
  int unsigned reset_offers;

  always @(posedge clk) begin
    rst_seen <= rst_n;
    if (!rst_seen && cycle > 0) begin
      if (fill_req_valid || cand_valid || k_valid || v_valid)
        fail("a valid output is high after a reset edge");
    end
    if (!rst_n && ((exp_valid && exp_ready) || (page_valid && page_ready))) reset_offers++;
    if (rst_n && !rst_seen && check_first) begin
      if (!(exp_valid && exp_ready))
        fail("expansion port took no transfer in the first cycle after reset");
      if (!(page_valid && page_ready))
        fail("page port took no transfer in the first cycle after reset");
      first_transfers++;
    end
    if (quiet && (fill_req_valid || cand_valid || k_valid || v_valid))
      fail("output valid after a flush");
  end

  // Fill writes that meet a gather, and gathers that wait on them
  int unsigned fill_gather_cycles;
  int unsigned bank_wait_cycles;
  int unsigned bank_wait_max;

  always @(posedge clk) begin
    if (running) begin
      if (u_dut.fill_wr_valid && (u_dut.u_k_gather.active_r || u_dut.u_v_gather.active_r))
        fill_gather_cycles++;
      if (u_dut.u_k_gather.bank_wait || u_dut.u_v_gather.bank_wait) bank_wait_cycles++;
      if (u_dut.u_k_gather.wait_run_r > bank_wait_max) bank_wait_max = u_dut.u_k_gather.wait_run_r;
      if (u_dut.u_v_gather.wait_run_r > bank_wait_max) bank_wait_max = u_dut.u_v_gather.wait_run_r;
    end
  end

  // Cut a job short by a flush or a reset once fills and gathers are under way
  typedef enum int unsigned {
    CUT_NONE,
    CUT_FLUSH,
    CUT_RESET
  } cut_e;

  task automatic cut_job(cut_e cut);
    longint unsigned limit;
    limit = cycle + WATCHDOG;
    while ((v_done < n_queries / 4 || outstanding == 0 || !u_dut.u_k_gather.active_r)
           && cycle < limit)
      @(posedge clk);
    if (cycle >= limit) fail("no point with fills and gathers in flight to cut the job at");
    $display("job %0d: cut by %s at cycle %0d with %0d of %0d queries done, %0d reads outstanding",
             job, cut == CUT_FLUSH ? "a flush" : "a reset", cycle, v_done, n_queries, outstanding);
    if (cut == CUT_FLUSH) begin
      // Hold the flush two cycles: the common FIFO and slice checks read their disable on the
      // current value, so a one-cycle flush of a stalled entry trips them
      flush   <= 1'b1;
      running <= 1'b0;
      repeat (2) @(posedge clk);
      flush <= 1'b0;
      quiet <= 1'b1;
      // Let the abandoned reads return, as the read port drains them
      while (outstanding != 0 && cycle < limit) @(posedge clk);
      repeat (4) @(posedge clk);
      $display("job %0d: %0d beats returned after the flush", job, stale_beats);
      if (stale_beats == 0) fail("no read returned after the flush");
    end else begin
      rst_n   <= 1'b0;
      running <= 1'b0;
      repeat (6) @(posedge clk);
    end
  endtask

  // Run one job to its end, or cut it short
  task automatic run_job(int unsigned queries, cut_e cut, bit from_reset);
    if (morton) make_morton_scene(queries);
    else make_scene(queries);
    page_reqs            = 0;
    coord_reqs           = 0;
    page_events          = 0;
    coord_events         = 0;
    long_bursts          = 0;
    cand_total           = 0;
    rows_checked         = 0;
    v_done               = 0;
    unpinned_fill_cycles = 0;
    stale_beats          = 0;
    fill_gather_cycles   = 0;
    bank_wait_cycles     = 0;
    bank_wait_max        = 0;
    first_transfers      = 0;
    reset_offers         = 0;
    sel_queue.delete();
    k_expect.delete();
    v_expect.delete();
    vreq_queue.delete();
    done_cycle.delete();
    $display("job %0d: %0d queries in %0d groups over %0d distinct pages", job, n_queries,
             n_groups, distinct_pages);
    if (from_reset) begin
      // Offer traffic during reset; it must wait, then go in the first cycle after reset
      check_first <= 1'b1;
      running     <= 1'b1;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      quiet <= 1'b0;
      @(posedge clk);
      check_first <= 1'b0;
      if (first_transfers == 0) fail("the first cycle after reset was not checked");
      $display("job %0d: %0d offers met a high ready in reset and were not taken", job,
               reset_offers);
    end else begin
      @(posedge clk);
      start <= 1'b1;
      quiet <= 1'b0;
      @(posedge clk);
      start   <= 1'b0;
      running <= 1'b1;
    end
    start_cycle   = cycle;
    last_progress = cycle;
    if (cut != CUT_NONE) begin
      cut_job(cut);
      return;
    end
    while (v_done < n_queries) begin
      @(posedge clk);
      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf(
             "no progress for %0d cycles, %0d of %0d queries done", WATCHDOG, v_done, n_queries));
        break;
      end
    end
    // Let outstanding fills drain before the next job starts
    while (outstanding != 0 && cycle - last_progress < WATCHDOG) @(posedge clk);
    repeat (4) @(posedge clk);
    running <= 1'b0;
    @(posedge clk);
    if (page_events != page_reqs || coord_events != coord_reqs)
      fail(
          $sformatf(
          "fetch events %0d/%0d, requests %0d/%0d", page_events, coord_events, page_reqs, coord_reqs
          ));
    $display("job %0d: %0d candidates and %0d gathered rows checked, %0d errors", job, cand_total,
             rows_checked, errors);
    $display(
        "job %0d: %0d page fetches (%0d with long latency) for %0d distinct pages, %0d cycles with an unpinned slot under fill",
        job, page_reqs, long_bursts, distinct_pages, unpinned_fill_cycles);
    $display(
        "job %0d: %0d cycles with a fill write during a gather, %0d cycles a gather waited on a bank, longest wait %0d",
        job, fill_gather_cycles, bank_wait_cycles, bank_wait_max);
  endtask

  // Cycles a query between the first and the last quarter of the job
  task automatic report_rate();
    real overall;
    real steady;
    int unsigned a;
    int unsigned b;
    a       = n_queries / 4;
    b       = 3 * n_queries / 4;
    overall = real'(done_cycle[n_queries-1] - start_cycle) / n_queries;
    steady  = real'(done_cycle[b] - done_cycle[a]) / (b - a);
    $display("job %0d: throughput %0.2f cycles a query overall, %0.2f in steady state (target 16)",
             job, overall, steady);
  endtask

  int unsigned queries;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("queries=%d", queries)) queries = 300;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg            = '0;
    cfg.opcode     = OP_ATTN;
    cfg.kv_addr    = KV_BASE;
    cfg.coord_addr = COORD_BASE;
    errors         = 0;
    running        = 1'b0;
    cycle          = 0;
    fast           = 1'b0;
    morton         = 1'b0;
    sel_limit      = 0;
    quiet          = 1'b0;
    check_first    = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Random groups over a window larger than the cache, with long page reads
    job = 1;
    run_job(queries, CUT_NONE, 1'b0);
    if (unpinned_fill_cycles == 0)
      fail("no slot was left unpinned under a fill, so the DR-01 case was not reached");
    job = 2;
    run_job(queries / 2, CUT_NONE, 1'b0);

    // Flush in mid-traffic, then a whole job
    job = 3;
    run_job(queries, CUT_FLUSH, 1'b0);
    job = 4;
    run_job(queries / 2, CUT_NONE, 1'b0);

    // Reset in mid-traffic, then a job whose first transfers meet the first cycle after reset
    job = 5;
    run_job(queries, CUT_RESET, 1'b0);
    job = 6;
    run_job(queries / 2, CUT_NONE, 1'b1);

    // Gathers of 32 points at full rate while fills keep arriving
    job       = 7;
    fast      = 1'b1;
    sel_limit = MAX_K;
    run_job(queries, CUT_NONE, 1'b0);
    if (fill_gather_cycles == 0 || bank_wait_cycles == 0)
      fail("no fill met a 32-point gather, so the DR-02 case was not reached");

    // Morton-ordered queries over single-page voxels at k = 16
    job       = 8;
    morton    = 1'b1;
    sel_limit = 16;
    run_job(queries, CUT_NONE, 1'b0);
    report_rate();

    if (errors != 0) $error("FAIL: %0d errors", errors);
    else $display("PASS");
    $finish;
  end

  // Keep the selection store's indices inside its entries once reset has been seen
  s_sel_store_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(u_dut.u_sel_store.rd_ptr_r) < ty_kvc_pkg::SEL_STORE_DEPTH
      && int'(u_dut.u_sel_store.wr_ptr_r) < ty_kvc_pkg::SEL_STORE_DEPTH)
  else
    $error(
        "selection store index out of range: read %0d, write %0d",
        u_dut.u_sel_store.rd_ptr_r,
        u_dut.u_sel_store.wr_ptr_r
    );

endmodule
