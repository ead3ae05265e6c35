// Output writer testbench: BF16 records against an exact model

module tb_out;

  import ty_pta_pkg::*;

  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned RUN_LIMIT = 400000;
  localparam int unsigned DONE_DELAY_MAX = 6;

  typedef struct {
    addr_t                addr;
    logic [AXI_LEN_W-1:0] len;
    beat_t                data[WR_MAX_BEATS];
  } burst_t;

  logic      clk;
  logic      rst_n;
  logic      start;
  job_cfg_t  cfg;
  logic      meta_valid;
  logic      meta_ready;
  rec_meta_t meta;
  logic      res_valid;
  logic      res_ready;
  attn_res_t res;
  logic      req_valid;
  logic      req_ready;
  wr_req_t   req;
  logic      beat_valid;
  logic      beat_ready;
  wr_beat_t  beat;
  logic      wr_done;
  logic      done;
  logic      evt_query;

  rec_meta_t metas         [$];
  attn_res_t results       [$];
  burst_t    expects       [$];
  wr_req_t   reqs          [$];
  burst_t    landed        [$];
  int        landed_beats  [$];
  longint    done_due      [$];
  int        beat_in_burst;
  int        bursts_seen;
  int        done_pulses;
  int        evt_pulses;
  int        errors;
  int        checks;
  longint    cycle;
  burst_t    current;

  ty_out u_out (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (1'b0),
      .i_start        (start),
      .i_cfg          (cfg),
      .i_meta_valid   (meta_valid),
      .o_meta_ready   (meta_ready),
      .i_meta         (meta),
      .i_res_valid    (res_valid),
      .o_res_ready    (res_ready),
      .i_res          (res),
      .o_wr_req_valid (req_valid),
      .i_wr_req_ready (req_ready),
      .o_wr_req       (req),
      .o_wr_beat_valid(beat_valid),
      .i_wr_beat_ready(beat_ready),
      .o_wr_beat      (beat),
      .i_wr_done      (wr_done),
      .o_done         (done),
      .o_evt_query    (evt_query)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // End the run at the first failure, so a broken writer cannot keep it printing
  task automatic stop(string msg);
    $error("tb_out: %s", msg);
    $display("tb_out: FAILED after %0d cycles", cycle);
    $finish;
  endtask

  // Cycle watchdog for the whole run
  initial begin
    repeat (RUN_LIMIT) @(posedge clk);
    stop($sformatf("watchdog, run not finished after %0d cycles", RUN_LIMIT));
  end

  // Compare a finished burst with the model
  function automatic int check_burst(input burst_t got, input wr_req_t got_req, input burst_t want);
    int mismatches;
    mismatches = 0;
    if (got_req.addr != want.addr || got_req.len != want.len) begin
      mismatches++;
      $display("tb_out: burst got addr %h len %0d, want addr %h len %0d", got_req.addr, got_req.len, want.addr,
               want.len);
    end
    for (int b = 0; b <= int'(want.len); b++) begin
      if (got.data[b] != want.data[b]) begin
        mismatches++;
        $display("tb_out: record %h beat %0d", want.addr, b);
        $display("        got  %h", got.data[b]);
        $display("        want %h", want.data[b]);
      end
    end
    return mismatches;
  endfunction

  // Memory side: requests, beats and delayed responses
  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) reqs.push_back(req);
      if (beat_valid && beat_ready) begin
        if (beat_in_burst >= WR_MAX_BEATS) begin
          errors++;
          $display("tb_out: burst longer than %0d beats", WR_MAX_BEATS);
        end else begin
          current.data[beat_in_burst] = beat.data;
        end
        if (beat.strb != '1) begin
          errors++;
          $display("tb_out: partial strobe %h", beat.strb);
        end
        beat_in_burst++;
        if (beat.last) begin
          landed.push_back(current);
          landed_beats.push_back(beat_in_burst);
          beat_in_burst = 0;
        end
      end

      // Beats may finish before their request is taken, so pair them in order
      while (reqs.size() != 0 && landed.size() != 0) begin
        wr_req_t got_req;
        burst_t  got;
        int      got_beats;
        got_req   = reqs.pop_front();
        got       = landed.pop_front();
        got_beats = landed_beats.pop_front();
        if (got_beats != int'(got_req.len) + 1) begin
          errors++;
          $display("tb_out: burst of %0d beats for len %0d", got_beats, got_req.len);
        end
        checks++;
        if (expects.size() == 0) begin
          errors++;
          $display("tb_out: burst at %h that the model does not expect", got_req.addr);
        end else begin
          errors += check_burst(got, got_req, expects.pop_front());
        end
        if (errors != 0) stop($sformatf("%0d errors at burst %0d", errors, bursts_seen));
        done_due.push_back(cycle + $urandom_range(1, DONE_DELAY_MAX));
        bursts_seen++;
      end
      if (done) done_pulses++;
      if (evt_query) evt_pulses++;
    end
  end

  always @(negedge clk) begin
    req_ready  <= ($urandom_range(0, 2) != 0);
    beat_ready <= ($urandom_range(0, 3) != 0);
    wr_done    <= 1'b0;
    if (done_due.size() != 0 && done_due[0] <= cycle) begin
      void'(done_due.pop_front());
      wr_done <= 1'b1;
    end
  end

  // Read one segment of the vector file
  task automatic read_segment(int fd, output int count, output int ok);
    string tag;
    int    code;
    int    kcode;
    int    c_log2;
    int    h_log2;
    logic [31:0] scale;
    addr_t out_addr;

    ok   = 0;
    code = $fscanf(fd, "%s", tag);
    if (code != 1) return;
    code = $fscanf(fd, "%d %d %d %h %h %d", kcode, c_log2, h_log2, scale, out_addr, count);
    if (tag != "S" || code != 6) begin
      $error("tb_out: bad segment line");
      return;
    end
    cfg             = '0;
    cfg.opcode      = OP_ATTN;
    cfg.k_log2_div8 = 2'(kcode);
    cfg.c_log2      = 3'(c_log2);
    cfg.h_log2      = 2'(h_log2);
    cfg.out_scale   = scale;
    cfg.out_addr    = out_addr;
    cfg.count       = 16'(count);
    metas.delete();
    results.delete();
    expects.delete();
    for (int j = 0; j < count; j++) begin
      rec_meta_t m;
      int        qidx;
      int        found;
      int        nsel;
      int        flags;
      int        nbeats;
      int        len;
      burst_t    want;
      code = $fscanf(fd, "%s %d %d %d %d", tag, qidx, found, nsel, flags);
      m.qidx = QUERY_IDX_W'(qidx);
      m.found = CAND_CNT_W'(found);
      m.n_sel = SEL_CNT_W'(nsel);
      m.flags = 3'(flags);
      for (int i = 0; i < MAX_K; i++) begin
        int value;
        code = $fscanf(fd, "%d", value);
        m.idx[i] = POINT_IDX_W'(value);
      end
      metas.push_back(m);
      code = $fscanf(fd, "%s %d", tag, nbeats);
      for (int b = 0; b < nbeats; b++) begin
        attn_res_t r;
        int        first;
        int        last;
        code = $fscanf(fd, "%s %d %d", tag, first, last);
        r.first = first[0];
        r.last = last[0];
        for (int h = 0; h < MAX_H; h++) begin
          int value;
          code = $fscanf(fd, "%d", value);
          r.wsum[h] = WSUM_W'(value);
        end
        for (int lane = 0; lane < VALUE_LANES; lane++) begin
          int value;
          code = $fscanf(fd, "%d", value);
          r.acc[lane] = ACC_W'(value);
        end
        results.push_back(r);
      end
      code = $fscanf(fd, "%s %h %d", tag, want.addr, len);
      if (tag != "W" || code != 3) begin
        $error("tb_out: bad burst line");
        return;
      end
      want.len = AXI_LEN_W'(len);
      for (int b = 0; b <= len; b++) begin
        code = $fscanf(fd, "%s %h", tag, want.data[b]);
      end
      expects.push_back(want);
    end
    ok = 1;
  endtask

  task automatic drive_metas();
    foreach (metas[i]) begin
      @(negedge clk);
      meta_valid = 1'b0;
      while ($urandom_range(0, 2) == 0) @(negedge clk);
      meta_valid = 1'b1;
      meta       = metas[i];
      @(posedge clk);
      while (!meta_ready) @(posedge clk);
    end
    @(negedge clk);
    meta_valid = 1'b0;
  endtask

  task automatic drive_results();
    foreach (results[i]) begin
      @(negedge clk);
      res_valid = 1'b0;
      while ($urandom_range(0, 3) == 0) @(negedge clk);
      res_valid = 1'b1;
      res       = results[i];
      @(posedge clk);
      while (!res_ready) @(posedge clk);
    end
    @(negedge clk);
    res_valid = 1'b0;
  endtask

  initial begin
    string  path;
    int     fd;
    int     count;
    int     ok;
    int     segments;
    longint begin_cycle;

    errors        = 0;
    checks        = 0;
    cycle         = 0;
    segments      = 0;
    beat_in_burst = 0;
    meta_valid    = 1'b0;
    res_valid     = 1'b0;
    meta          = '0;
    res           = '0;
    start         = 1'b0;
    cfg           = '0;
    rst_n         = 1'b0;
    if (!$value$plusargs("vectors=%s", path)) path = "build/select/out_vec.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("tb_out: cannot open %s", path);
      $finish;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    forever begin
      read_segment(fd, count, ok);
      if (!ok) break;
      bursts_seen = 0;
      done_pulses = 0;
      evt_pulses  = 0;
      begin_cycle = cycle;
      @(negedge clk);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      fork
        drive_metas();
        drive_results();
        begin
          while (done_pulses == 0 && cycle - begin_cycle < WATCHDOG) @(posedge clk);
          if (done_pulses == 0) stop($sformatf("no done after %0d cycles", WATCHDOG));
        end
      join
      repeat (20) @(posedge clk);
      if (bursts_seen != count || evt_pulses != count || done_pulses != 1 || expects.size() != 0) begin
        errors++;
        $display("tb_out: segment %0d saw %0d bursts, %0d events, %0d done pulses for %0d records", segments,
                 bursts_seen, evt_pulses, done_pulses, count);
      end
      $display("tb_out: segment %0d k %0d C %0d scale %h, %0d records in %0d cycles", segments, k_of(cfg.k_log2_div8),
               1 << cfg.c_log2, cfg.out_scale, count, cycle - begin_cycle);
      segments++;
    end

    $fclose(fd);
    $display("tb_out: %0d segments, %0d bursts checked, %0d errors", segments, checks, errors);
    if (segments == 0 || checks == 0) $error("tb_out: nothing was checked");
    if (errors != 0) $error("tb_out: FAILED");
    else $display("tb_out: PASSED");
    $finish;
  end

endmodule
