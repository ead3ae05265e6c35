// Query stream unit testbench

module tb_ty_qry;
  import ty_pta_pkg::*;

  localparam addr_t QUERY_REGION = 40'h02_0010_0000;
  localparam addr_t QROW_REGION = 40'h02_0040_0000;
  localparam int unsigned QROW_BYTES = 64;
  localparam int unsigned JOB_CYCLES = 200000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic flush = 1'b0;
  logic start = 1'b0;
  job_cfg_t cfg;

  always #1 i_clk = !i_clk;

  logic     qp_req_valid;
  logic     qp_req_ready = 1'b0;
  rd_req_t  qp_req;
  logic     qp_beat_valid = 1'b0;
  logic     qr_req_valid;
  logic     qr_req_ready = 1'b0;
  rd_req_t  qr_req;
  logic     qr_beat_valid = 1'b0;
  rd_beat_t rd_beat;
  logic     query_valid;
  logic     query_ready = 1'b0;
  query_t   query;
  logic     qrow_valid;
  logic     qrow_ready = 1'b0;
  qrow_t    qrow;

  ty_qry u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_start        (start),
      .i_cfg          (cfg),
      .o_qp_req_valid (qp_req_valid),
      .i_qp_req_ready (qp_req_ready),
      .o_qp_req       (qp_req),
      .i_qp_beat_valid(qp_beat_valid),
      .i_qp_beat      (rd_beat),
      .o_qr_req_valid (qr_req_valid),
      .i_qr_req_ready (qr_req_ready),
      .o_qr_req       (qr_req),
      .i_qr_beat_valid(qr_beat_valid),
      .i_qr_beat      (rd_beat),
      .o_query_valid  (query_valid),
      .i_query_ready  (query_ready),
      .o_query        (query),
      .o_qrow_valid   (qrow_valid),
      .i_qrow_ready   (qrow_ready),
      .o_qrow         (qrow)
  );

  // Knobs
  int unsigned rd_ready_pct = 70;
  int unsigned rd_beat_pct = 80;
  int unsigned rd_lat_max = 40;
  int unsigned query_pct = 70;
  int unsigned qrow_pct = 70;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge i_clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------- memory
  logic [7:0] mem[longint unsigned];

  function automatic logic [7:0] mem_byte(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function automatic beat_t mem_beat(addr_t addr);
    beat_t data;
    for (int b = 0; b < AXI_BEAT_BYTES; b++) data[8*b+:8] = mem_byte(64'(addr) + 64'(b));
    return data;
  endfunction

  typedef struct {
    addr_t       addr;
    int unsigned len;
    int unsigned beat;
    int unsigned due;
  } rd_burst_t;

  rd_burst_t   rd_q              [2] [$];
  int unsigned qr_beats_sent = 0;
  addr_t       rd_lo             [2];
  addr_t       rd_hi             [2];

  task automatic check_rd_req(int unsigned client, rd_req_t req);
    checks++;
    if (req.addr[4:0] != 0)
      fail($sformatf("read %0d address %h not beat aligned", client, req.addr));
    if (int'(req.len) >= AXI_MAX_BEATS) fail($sformatf("read %0d len %0d", client, req.len));
    if (int'(req.addr[11:5]) + int'(req.len) >= 128)
      fail($sformatf("read %0d crosses 4 KiB at %h", client, req.addr));
    if (req.addr < rd_lo[client] || req.addr + 40'(32 * (int'(req.len) + 1)) > rd_hi[client])
      fail($sformatf("read %0d at %h len %0d outside its array", client, req.addr, req.len));
  endtask

  // Both read clients share one beat bus
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_q[0].delete();
      rd_q[1].delete();
      qp_req_ready  <= 1'b0;
      qr_req_ready  <= 1'b0;
      qp_beat_valid <= 1'b0;
      qr_beat_valid <= 1'b0;
    end else begin
      if (qp_req_valid && qp_req_ready) begin
        check_rd_req(0, qp_req);
        rd_q[0].push_back('{qp_req.addr, qp_req.len, 0, cycle + 2 + $urandom % rd_lat_max});
      end
      if (qr_req_valid && qr_req_ready) begin
        check_rd_req(1, qr_req);
        rd_q[1].push_back('{qr_req.addr, qr_req.len, 0, cycle + 2 + $urandom % rd_lat_max});
      end
      qp_req_ready  <= chance(rd_ready_pct);
      qr_req_ready  <= chance(rd_ready_pct);
      qp_beat_valid <= 1'b0;
      qr_beat_valid <= 1'b0;
      if (chance(rd_beat_pct)) begin
        int unsigned first;
        first = $urandom % 2;
        for (int step = 0; step < 2; step++) begin
          int unsigned client;
          client = (first + step) % 2;
          if (rd_q[client].size() != 0 && rd_q[client][0].due <= cycle) begin
            rd_burst_t burst;
            burst = rd_q[client][0];
            rd_beat.data   <= mem_beat(burst.addr + 40'(32 * burst.beat));
            rd_beat.sub_id <= '0;
            rd_beat.last   <= (burst.beat == burst.len);
            rd_beat.err    <= 1'b0;
            if (client == 0) qp_beat_valid <= 1'b1;
            else qr_beat_valid <= 1'b1;
            if (client == 1) qr_beats_sent++;
            if (burst.beat == burst.len) void'(rd_q[client].pop_front());
            else rd_q[client][0].beat = burst.beat + 1;
            break;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- consumers
  int unsigned n_queries = 0;
  int unsigned got_query = 0;
  int unsigned got_qrow = 0;
  addr_t       src_addr;
  addr_t       aux_addr;
  bit          hold_query = 1'b0;
  bit          hold_qrow = 1'b0;

  function automatic coord_t half_at(addr_t addr);
    return coord_t'({mem_byte(64'(addr) + 1), mem_byte(64'(addr))});
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      query_ready <= 1'b0;
      qrow_ready  <= 1'b0;
    end else begin
      if (query_valid && query_ready) begin
        addr_t rec;
        rec = src_addr + 40'(8 * got_query);
        checks++;
        if (got_query >= n_queries) fail("query beyond the count");
        else if (query.qidx != query_idx_t'(got_query) || query.x != half_at(
                rec
            ) || query.y != half_at(
                rec + 2
            ) || query.z != half_at(
                rec + 4
            ))
          fail($sformatf(
               "query %0d: got index %0d (%0d, %0d, %0d)",
               got_query,
               query.qidx,
               query.x,
               query.y,
               query.z
               ));
        got_query++;
      end
      if (qrow_valid && qrow_ready) begin
        addr_t row;
        row = aux_addr + 40'(QROW_BYTES * got_qrow);
        checks++;
        if (got_qrow >= n_queries) fail("Q row beyond the count");
        else if (qrow.qidx != query_idx_t'(got_qrow) || qrow.q != {mem_beat(
                row + 32
            ), mem_beat(
                row
            )})
          fail($sformatf("Q row %0d: index %0d or data wrong", got_qrow, qrow.qidx));
        got_qrow++;
      end
      query_ready <= !hold_query && chance(query_pct);
      qrow_ready  <= !hold_qrow && chance(qrow_pct);
    end
  end

  // ---------------------------------------------------------------- sequence
  task automatic load_job(int unsigned n, addr_t src, addr_t aux);
    mem.delete();
    qr_beats_sent = 0;
    n_queries = n;
    got_query = 0;
    got_qrow = 0;
    src_addr = src;
    aux_addr = aux;
    for (int i = 0; i < int'(n); i++) begin
      for (int b = 0; b < 8; b++) mem[64'(src)+64'(8*i+b)] = 8'($urandom);
      for (int b = 0; b < int'(QROW_BYTES); b++) mem[64'(aux)+64'(QROW_BYTES*i+b)] = 8'($urandom);
    end
    rd_lo[0] = src;
    rd_hi[0] = src + 40'(32 * ((n + 3) / 4));
    rd_lo[1] = aux;
    rd_hi[1] = aux + 40'(QROW_BYTES * n);
    cfg = '0;
    cfg.opcode   = OP_ATTN;
    cfg.count    = 16'(n);
    cfg.src_addr = src;
    cfg.aux_addr = aux;
    @(posedge i_clk);
    start <= 1'b1;
    @(posedge i_clk);
    start <= 1'b0;
  endtask

  task automatic wait_quiet();
    int unsigned guard;
    guard = 0;
    while ((rd_q[0].size() != 0 || rd_q[1].size() != 0) && guard < 10000) begin
      @(posedge i_clk);
      guard++;
    end
    if (guard >= 10000) fail("memory did not go quiet");
    repeat (4) @(posedge i_clk);
  endtask

  task automatic run_job(string name, int unsigned n, addr_t src, addr_t aux);
    int unsigned waited;
    int unsigned errors_at_start;
    errors_at_start = errors;
    load_job(n, src, aux);
    waited = 0;
    while ((got_query != n || got_qrow != n) && waited < JOB_CYCLES) begin
      @(posedge i_clk);
      waited++;
    end
    if (waited >= JOB_CYCLES)
      fail($sformatf("watchdog: %s stopped at %0d queries and %0d rows", name, got_query, got_qrow
           ));
    repeat (50) @(posedge i_clk);
    checks++;
    if (query_valid || qrow_valid || qp_req_valid || qr_req_valid)
      fail($sformatf("%s: activity after the last query", name));
    wait_quiet();
    $display("[%0d] %s: %0d queries in %0d cycles, %s", cycle, name, n, waited,
             errors == errors_at_start ? "pass" : "FAIL");
  endtask

  // One stream stalls completely while the other runs to its end
  task automatic run_stalled(string name, int unsigned n, bit stall_rows);
    int unsigned waited;
    int unsigned errors_at_start;
    errors_at_start = errors;
    hold_qrow = stall_rows;
    hold_query = !stall_rows;
    load_job(n, QUERY_REGION + 40'(32 * ($urandom % 512)),
             QROW_REGION + 40'(64 * ($urandom % 512)));
    waited = 0;
    while ((stall_rows ? got_query : got_qrow) != n && waited < JOB_CYCLES) begin
      @(posedge i_clk);
      waited++;
    end
    checks++;
    if (waited >= JOB_CYCLES)
      fail($sformatf("%s: the free stream was blocked by the stalled one", name));

    // Rows read ahead while the attention side takes none
    if (stall_rows) begin
      wait_quiet();
      checks++;
      if (qr_beats_sent < 2 * 24)
        fail($sformatf("%s: only %0d Q row beats buffered", name, qr_beats_sent));
      $display("[%0d] %s: %0d Q rows read ahead", cycle, name, qr_beats_sent / 2);
    end
    hold_qrow  = 1'b0;
    hold_query = 1'b0;
    while ((got_query != n || got_qrow != n) && waited < 2 * JOB_CYCLES) begin
      @(posedge i_clk);
      waited++;
    end
    if (got_query != n || got_qrow != n) fail($sformatf("watchdog: %s did not finish", name));
    wait_quiet();
    $display("[%0d] %s: %0d queries, %s", cycle, name, n,
             errors == errors_at_start ? "pass" : "FAIL");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ty_qry: seed %0d", seed);
    cfg = '0;
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (2) @(posedge i_clk);

    run_job("small", 5, QUERY_REGION, QROW_REGION);
    run_job("one query", 1, QUERY_REGION + 32, QROW_REGION + 64);
    run_job("empty", 0, QUERY_REGION, QROW_REGION);
    run_job("4 KiB crossing", 333, QUERY_REGION + 4096 - 64, QROW_REGION + 4096 - 192);

    // Random read latency and consumers
    for (int job = 0; job < 4; job++) begin
      run_job($sformatf("random %0d", job), 1 + $urandom % 600,
              QUERY_REGION + 40'(32 * ($urandom % 4096)),
              QROW_REGION + 40'(64 * ($urandom % 4096)));
    end

    // Full rate
    rd_ready_pct = 100;
    rd_beat_pct = 100;
    rd_lat_max = 4;
    query_pct = 100;
    qrow_pct = 100;
    run_job("full rate", 1000, QUERY_REGION, QROW_REGION);
    rd_ready_pct = 70;
    rd_beat_pct = 80;
    rd_lat_max = 40;
    query_pct = 70;
    qrow_pct = 70;

    // Streams are independent
    run_stalled("rows stalled", 300, 1'b1);
    run_stalled("queries stalled", 300, 1'b0);

    // Flush and reset in mid-traffic, then a clean job
    load_job(400, QUERY_REGION, QROW_REGION);
    repeat (150) @(posedge i_clk);
    flush <= 1'b1;
    repeat (2) @(posedge i_clk);
    flush <= 1'b0;
    wait_quiet();
    run_job("after flush", 90, QUERY_REGION + 4096, QROW_REGION + 8192);
    load_job(400, QUERY_REGION, QROW_REGION);
    repeat (150) @(posedge i_clk);
    i_rst_n <= 1'b0;
    repeat (2) @(posedge i_clk);
    i_rst_n <= 1'b1;
    run_job("after reset", 70, QUERY_REGION + 512, QROW_REGION + 1024);

    if (errors != 0) $error("tb_ty_qry: FAIL, %0d errors in %0d checks", errors, checks);
    else $display("tb_ty_qry: PASS, %0d checks", checks);
    $finish;
  end

  // Cycle watchdog for the whole run
  initial begin
    repeat (2000000) @(posedge i_clk);
    $error("tb_ty_qry: watchdog expired");
    $finish;
  end

  a_reset_quiet :
  assert property (@(posedge i_clk) disable iff (cycle < 2) !i_rst_n && $past(
      !i_rst_n
  ) |-> !qp_req_valid && !qr_req_valid && !query_valid && !qrow_valid);

endmodule
