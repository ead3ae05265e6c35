// Attention datapath against a double precision softmax

module tb_attn;
  import ty_pta_pkg::*;
  import tb_fp32_pkg::*;

  parameter bit BIAS_EN = 1'b1;

  localparam int unsigned MAXQ = 96;
  localparam int unsigned WATCHDOG = 200000;
  localparam real TWO_M24 = 5.9604644775390625e-8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  always #5 clk = ~clk;

  job_cfg_t   cfg;
  logic       start = 1'b0;
  logic       qrow_valid = 1'b0;
  logic       qrow_ready;
  qrow_t      qrow;
  logic       k_valid = 1'b0;
  logic       k_ready;
  kv_beat_t   k_beat;
  logic       vreq_valid;
  logic       vreq_ready = 1'b0;
  query_idx_t vreq_qidx;
  logic       v_valid = 1'b0;
  logic       v_ready;
  kv_beat_t   v_beat;
  logic       res_valid;
  logic       res_ready = 1'b0;
  attn_res_t  res;
  logic       busy_evt;
  logic       err_valid;
  logic       bias_req_valid;
  logic       bias_req_ready = 1'b0;
  rd_req_t    bias_req;
  logic       bias_beat_valid = 1'b0;
  rd_beat_t   bias_beat;

  ty_attn #(
      .BIAS_EN(BIAS_EN)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (flush),
      .i_start          (start),
      .i_cfg            (cfg),
      .o_bias_req_valid (bias_req_valid),
      .i_bias_req_ready (bias_req_ready),
      .o_bias_req       (bias_req),
      .i_bias_beat_valid(bias_beat_valid),
      .i_bias_beat      (bias_beat),
      .o_err_valid      (err_valid),
      .i_qrow_valid     (qrow_valid),
      .o_qrow_ready     (qrow_ready),
      .i_qrow           (qrow),
      .i_k_valid        (k_valid),
      .o_k_ready        (k_ready),
      .i_k              (k_beat),
      .o_vreq_valid     (vreq_valid),
      .i_vreq_ready     (vreq_ready),
      .o_vreq_qidx      (vreq_qidx),
      .i_v_valid        (v_valid),
      .o_v_ready        (v_ready),
      .i_v              (v_beat),
      .o_res_valid      (res_valid),
      .i_res_ready      (res_ready),
      .o_res            (res),
      .o_evt_mac_busy   (busy_evt)
  );

  // Job and scene
  int                 k_sel;
  int                 c_chan;
  int                 h_heads;
  int                 queries;
  bit                 bias_on;
  bit                 gaps;
  bit                 partial = 1'b0;
  real                scale             [   8];
  real                bias              [  27] [ 8];
  logic        [31:0] bias_bits         [  27] [ 8];
  int                 n_sel             [MAXQ];
  byte                q_val             [MAXQ] [64];
  byte                k_val             [MAXQ] [32] [64];
  byte                v_val             [MAXQ] [32] [64];
  int                 off               [MAXQ] [32];

  int                 errors = 0;
  int                 job_errors_at = 0;
  int                 checked = 0;
  longint             cycle = 0;
  int unsigned        busy_count = 0;
  longint             first_cycle       [MAXQ];
  int unsigned        busy_at           [MAXQ];
  int unsigned        vreq_list         [   $];
  int                 results_seen;
  bit                 err_seen;

  // Sample outputs at the falling edge, halfway between updates
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (busy_evt) busy_count = busy_count + 1;
    if (err_valid === 1'b1) err_seen = 1'b1;
  end

  function automatic real abs_r(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // Reference weights of one head from the specification, with the
  // tolerance of each weight
  task automatic ref_weights(int q, int h, output real w[32], output real tol[32]);
    int d;
    int l[32];
    real b[32];
    real z[32];
    real e[32];
    real p[32];
    real m;
    real sum;
    int r0;
    int n;
    n = n_sel[q];
    d = c_chan / h_heads;
    for (int j = 0; j < n; j++) begin
      l[j] = 0;
      for (int c = h * d; c < (h + 1) * d; c++) l[j] += int'(q_val[q][c]) * int'(k_val[q][j][c]);
      b[j] = bias_on ? bias[off[q][j]][h] : 0.0;
      z[j] = f32(f32(real'(l[j]) * scale[h]) + b[j]);
    end
    r0 = 0;
    for (int j = 1; j < n; j++) if (z[j] > z[r0]) r0 = j;
    m = 0.0;
    for (int j = 0; j < n; j++) begin
      e[j] = f32(f32(real'(l[j] - l[r0]) * scale[h]) + f32(b[j] - b[r0]));
      if (e[j] > m) m = e[j];
    end
    sum = 0.0;
    for (int j = 0; j < n; j++) begin
      p[j] = $exp(f32(e[j] - m));
      if (p[j] < 1.1754943508222875e-38) p[j] = 0.0;
      sum += p[j];
    end
    for (int j = 0; j < n; j++) begin
      w[j] = p[j] / sum * 65536.0;
      if (w[j] > 65535.0) w[j] = 65535.0;
      tol[j] = 0.5 + w[j] * real'(8 + 2 * n) * TWO_M24;
    end
  endtask

  // Check one query's result beats against the reference
  task automatic check_query(int q, attn_res_t beats[4]);
    real    w        [32];
    real    tol      [32];
    real    acc_ref;
    real    acc_tol;
    real    wsum_ref;
    real    wsum_tol;
    longint got;
    int     d;
    d = c_chan / h_heads;
    for (int h = 0; h < 8; h++) begin
      got = longint'(beats[0].wsum[h]);
      if (h >= h_heads || n_sel[q] == 0) begin
        if (got != 0) begin
          errors++;
          $display("FAIL query %0d head %0d weight sum %0d, expected 0", q, h, got);
        end
        continue;
      end
      ref_weights(q, h, w, tol);
      wsum_ref = 0.0;
      wsum_tol = 0.0;
      for (int j = 0; j < n_sel[q]; j++) begin
        wsum_ref += w[j];
        wsum_tol += tol[j];
      end
      if (got > 65536 + n_sel[q] || got < 65536 - n_sel[q] || abs_r(
              real'(got) - wsum_ref
          ) > wsum_tol) begin
        errors++;
        $display("FAIL query %0d head %0d weight sum %0d, reference %0.3f, %0d keys", q, h, got,
                 wsum_ref, n_sel[q]);
      end
      for (int c = h * d; c < (h + 1) * d; c++) begin
        acc_ref = 0.0;
        acc_tol = 0.0;
        for (int j = 0; j < n_sel[q]; j++) begin
          acc_ref += w[j] * real'(v_val[q][j][c]);
          acc_tol += tol[j] * abs_r(real'(v_val[q][j][c]));
        end
        got = longint'($signed(beats[c/16].acc[c%16]));
        checked++;
        if (abs_r(real'(got) - acc_ref) > acc_tol + 1.0e-6) begin
          errors++;
          if (errors - job_errors_at < 10)
            $display(
                "FAIL query %0d channel %0d acc %0d, reference %0.3f, tolerance %0.3f",
                q,
                c,
                got,
                acc_ref,
                acc_tol
            );
        end
      end
    end
    for (int c = c_chan; c < 16 * ((c_chan + 15) / 16); c++) begin
      if (beats[c/16].acc[c%16] != '0) begin
        errors++;
        $display("FAIL query %0d channel %0d beyond C is %0d", q, c, beats[c/16].acc[c%16]);
      end
    end
  endtask

  // Scene: random values, or the corner-case modes
  localparam int MODE_RANDOM = 0;
  localparam int MODE_NEAR_EQUAL = 1;
  localparam int MODE_DOMINANT = 2;
  localparam int MODE_FULL = 3;

  task automatic make_scene(int mode);
    for (int q = 0; q < queries; q++) begin
      case (mode)
        MODE_FULL: n_sel[q] = k_sel;
        MODE_DOMINANT, MODE_NEAR_EQUAL: n_sel[q] = $urandom_range(k_sel, 2);
        default: begin
          n_sel[q] = $urandom_range(k_sel, 0);
          if (q % 5 == 1) n_sel[q] = k_sel;
          if (q % 7 == 3) n_sel[q] = 0;
        end
      endcase
      for (int c = 0; c < 64; c++) q_val[q][c] = byte'($urandom);
      for (int j = 0; j < 32; j++) begin
        off[q][j] = $urandom_range(26, 0);
        for (int c = 0; c < 64; c++) begin
          k_val[q][j][c] = byte'($urandom);
          v_val[q][j][c] = byte'($urandom);
        end
      end
      if (mode == MODE_NEAR_EQUAL) begin
        // Logits near 10^6 that differ by a few units
        for (int c = 0; c < 64; c++) q_val[q][c] = 8'sd127;
        for (int j = 0; j < 32; j++) begin
          for (int c = 0; c < 64; c++) k_val[q][j][c] = 8'sd127;
          k_val[q][j][$urandom_range(63, 0)] = byte'(127 - $urandom_range(2, 0));
        end
      end
      if (mode == MODE_DOMINANT) begin
        // One key far ahead of the rest in every head
        int dom;
        dom = $urandom_range(n_sel[q] - 1, 0);
        for (int c = 0; c < 64; c++) begin
          q_val[q][c] = 8'sd100;
          for (int j = 0; j < 32; j++) k_val[q][j][c] = byte'($urandom_range(20, 0) - 10);
          k_val[q][dom][c] = 8'sd120;
        end
      end
    end
  endtask

  task automatic make_bias(bit random_values);
    for (int o = 0; o < 27; o++) begin
      for (int h = 0; h < 8; h++) begin
        bias[o][h] = random_values ? f32((real'($urandom_range(2000, 0)) - 1000.0) / 128.0) : 0.0;
        bias_bits[o][h] = bits32(bias[o][h]);
      end
    end
  endtask

  // Bias table reads, 27 beats after a random delay
  task automatic serve_bias();
    forever begin
      @(negedge clk);
      if (!rst_n || bias_req_valid !== 1'b1) continue;
      bias_req_ready = 1'b1;
      @(posedge clk);
      #1;
      bias_req_ready = 1'b0;
      if (bias_req.len != 8'd26) begin
        errors++;
        $display("FAIL bias read of %0d beats", bias_req.len + 1);
      end
      repeat ($urandom_range(6, 1)) @(posedge clk);
      for (int o = 0; o < 27; o++) begin
        #1;
        bias_beat_valid = 1'b1;
        bias_beat       = '0;
        bias_beat.last  = (o == 26);
        for (int h = 0; h < 8; h++) bias_beat.data[32*h+:32] = bias_bits[o][h];
        @(posedge clk);
        #1;
        bias_beat_valid = 1'b0;
        if (gaps && $urandom_range(3, 0) == 0) @(posedge clk);
      end
    end
  endtask

  // Split n rows into beats of one to four rows
  task automatic make_packing(int n, output int sizes[$]);
    int left;
    sizes.delete();
    left = n;
    if (n == 0) sizes.push_back(0);
    while (left > 0) begin
      int take;
      take = ((gaps || partial) && $urandom_range(2, 0) == 0) ? $urandom_range(4, 1) : 4;
      if (take > left) take = left;
      sizes.push_back(take);
      left -= take;
    end
  endtask

  task automatic send_rows(bit is_value, int q);
    int sizes[$];
    int j;
    kv_beat_t beat;
    make_packing(n_sel[q], sizes);
    j = 0;
    foreach (sizes[b]) begin
      beat       = '0;
      beat.qidx  = query_idx_t'(q);
      beat.first = (b == 0);
      beat.last  = (b == sizes.size() - 1);
      for (int g = 0; g < sizes[b]; g++) begin
        beat.valid[g] = 1'b1;
        beat.off[g]   = OFFSET_W'(off[q][j]);
        for (int c = 0; c < 64; c++) beat.row[g][c] = is_value ? v_val[q][j][c] : k_val[q][j][c];
        j++;
      end
      if (gaps) repeat ($urandom_range(2, 0)) @(posedge clk);
      #1;
      if (is_value) begin
        v_beat  = beat;
        v_valid = 1'b1;
        do @(negedge clk); while (!v_ready);
        @(posedge clk);
        #1;
        v_valid = 1'b0;
      end else begin
        k_beat  = beat;
        k_valid = 1'b1;
        do @(negedge clk); while (!k_ready);
        @(posedge clk);
        #1;
        k_valid = 1'b0;
      end
    end
  endtask

  task automatic drive_qrows();
    for (int q = 0; q < queries; q++) begin
      if (gaps) repeat ($urandom_range(3, 0)) @(posedge clk);
      #1;
      qrow.qidx = query_idx_t'(q);
      for (int c = 0; c < 64; c++) qrow.q[c] = q_val[q][c];
      qrow_valid = 1'b1;
      do @(negedge clk); while (!qrow_ready);
      @(posedge clk);
      #1;
      qrow_valid = 1'b0;
    end
  endtask

  task automatic drive_keys();
    for (int q = 0; q < queries; q++) send_rows(1'b0, q);
  endtask

  task automatic drive_values();
    for (int n = 0; n < queries; n++) begin
      int q;
      while (vreq_list.size() == 0) @(posedge clk);
      q = vreq_list.pop_front();
      if (q != n) begin
        errors++;
        $display("FAIL value request for query %0d, expected %0d", q, n);
      end
      send_rows(1'b1, q);
    end
  endtask

  // Requests and results, with random backpressure when gaps are on
  always @(negedge clk) begin
    if (rst_n && vreq_valid && vreq_ready) vreq_list.push_back(int'(vreq_qidx));
  end

  always @(posedge clk) begin
    #1;
    vreq_ready = !gaps || ($urandom_range(3, 0) != 0);
    res_ready  = !gaps || ($urandom_range(3, 0) != 0);
  end

  task automatic collect();
    attn_res_t beats     [4];
    int        per_query;
    per_query = (c_chan + 15) / 16;
    for (int q = 0; q < queries; q++) begin
      for (int b = 0; b < per_query; b++) begin
        do @(negedge clk); while (!(res_valid && res_ready));
        beats[b] = res;
        if (res.first != (b == 0) || res.last != (b == per_query - 1)) begin
          errors++;
          $display("FAIL query %0d beat %0d first %b last %b", q, b, res.first, res.last);
        end
        if (b == 0) begin
          first_cycle[q] = cycle;
          busy_at[q]     = busy_count;
        end
      end
      check_query(q, beats);
      results_seen++;
    end
  endtask

  task automatic start_job(int kcode, int clog2, int hlog2, bit with_bias);
    cfg             = '0;
    cfg.opcode      = OP_ATTN;
    cfg.k_log2_div8 = 2'(kcode);
    cfg.c_log2      = 3'(clog2);
    cfg.h_log2      = 2'(hlog2);
    cfg.bias_on     = with_bias;
    cfg.bias_addr   = 40'h10_0000;
    k_sel           = 8 << kcode;
    c_chan          = 1 << clog2;
    h_heads         = 1 << hlog2;
    bias_on         = with_bias;
    for (int h = 0; h < 8; h++) cfg.head_scale[h] = bits32(scale[h]);
    @(posedge clk);
    #1;
    start = 1'b1;
    @(posedge clk);
    #1;
    start = 1'b0;
  endtask

  task automatic run_job(string name, int kcode, int clog2, int hlog2, bit with_bias, int mode,
                         int count);
    longint      begin_cycle;
    int unsigned begin_busy;
    int unsigned mac_ops;
    queries      = count;
    results_seen = 0;
    k_sel        = 8 << kcode;
    c_chan       = 1 << clog2;
    h_heads      = 1 << hlog2;
    vreq_list.delete();
    make_scene(mode);
    $display("tb_attn: %s: k=%0d C=%0d H=%0d bias %0d gaps %0d partial %0d, %0d queries", name,
             8 << kcode, 1 << clog2, 1 << hlog2, with_bias, gaps, partial, count);
    start_job(kcode, clog2, hlog2, with_bias);
    begin_cycle = cycle;
    begin_busy  = busy_count;
    err_seen    = 1'b0;
    fork
      begin
        fork
          begin
            fork
              drive_qrows();
              drive_keys();
              drive_values();
              collect();
            join
          end
          begin
            while (cycle - begin_cycle < WATCHDOG) @(posedge clk);
            $error("tb_attn: watchdog expired in %s after %0d of %0d results", name, results_seen,
                   queries);
            $finish;
          end
        join_any
        disable fork;
      end
    join
    if (err_seen) begin
      errors++;
      $display("FAIL unexpected bias error");
    end

    // Q.K takes four keys and A.V two keys a cycle, whatever the beat packing
    mac_ops = 0;
    for (int q = 0; q < queries; q++) mac_ops += (n_sel[q] + 3) / 4 + (n_sel[q] + 1) / 2;
    repeat (2) @(negedge clk);
    if (busy_count - begin_busy != mac_ops) begin
      errors++;
      $display("FAIL %0d busy MAC cycles, expected %0d", busy_count - begin_busy, mac_ops);
    end
    $display("tb_attn: %s done, %0d failures", name, errors - job_errors_at);
    job_errors_at = errors;
  endtask

  // Throughput at a fixed shape with inputs always available
  task automatic measure(output real per_query, output real busy_share);
    int lo;
    int hi;
    lo = 8;
    hi = queries - 8;
    per_query = real'(first_cycle[hi] - first_cycle[lo]) / real'(hi - lo);
    busy_share = real'(busy_at[hi] - busy_at[lo]) / real'(first_cycle[hi] - first_cycle[lo]);
  endtask

  initial begin
    real per_query;
    real busy_share;
    int  seed;
    for (int h = 0; h < 8; h++) scale[h] = 1.0 / 64.0;
    make_bias(1'b0);
    fork
      serve_bias();
    join_none
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Every legal (C, H) pair, random n_sel from 0 to k
    gaps  = 1'b1;
    for (int clog2 = 2; clog2 <= 6; clog2++) begin
      for (int hlog2 = 0; hlog2 <= 3 && hlog2 <= clog2 - 2; hlog2++) begin
        for (int h = 0; h < 8; h++) scale[h] = f32(real'($urandom_range(64, 1)) / 1024.0);
        run_job("shape", (clog2 + hlog2) % 3, clog2, hlog2, 1'b0, MODE_RANDOM, 12);
      end
    end

    // Each k with and without bias
    for (int kcode = 0; kcode < 3; kcode++) begin
      for (int with_bias = 0; with_bias <= int'(BIAS_EN); with_bias++) begin
        for (int h = 0; h < 8; h++) scale[h] = f32(real'($urandom_range(200, 1)) / 4096.0);
        make_bias(1'b1);
        run_job("random", kcode, 6, kcode, with_bias[0], MODE_RANDOM, 24);
      end
    end

    // Large near-equal logits, and one dominant key at a large scale
    for (int h = 0; h < 8; h++) scale[h] = 1.1;
    run_job("near equal", 1, 6, 0, 1'b0, MODE_NEAR_EQUAL, 16);
    run_job("near equal", 2, 6, 2, 1'b0, MODE_NEAR_EQUAL, 16);
    for (int h = 0; h < 8; h++) scale[h] = 64.0;
    run_job("dominant", 1, 6, 3, 1'b0, MODE_DOMINANT, 16);
    run_job("dominant", 2, 6, 1, BIAS_EN, MODE_DOMINANT, 16);

    // Flush in mid-job, then a clean job
    for (int h = 0; h < 8; h++) scale[h] = 1.0 / 64.0;
    queries = 16;
    k_sel   = 16;
    make_scene(MODE_RANDOM);
    start_job(1, 6, 2, 1'b0);
    fork
      begin
        fork
          begin
            fork
              drive_qrows();
              drive_keys();
            join
          end
          repeat (40) @(posedge clk);
        join_any
        disable fork;
      end
    join
    #1;
    k_valid    = 1'b0;
    qrow_valid = 1'b0;
    flush      = 1'b1;
    @(posedge clk);
    #1;
    flush = 1'b0;
    $display("tb_attn: flushed in mid-job");
    run_job("after flush", 1, 6, 2, 1'b0, MODE_RANDOM, 16);

    // Rates with inputs always available, in full beats and in beats of one to four rows
    gaps = 1'b0;
    for (int h = 0; h < 8; h++) scale[h] = 1.0 / 256.0;
    for (int packing = 0; packing < 2; packing++) begin
      partial = packing[0];
      run_job("rate", 1, 6, 3, 1'b0, MODE_FULL, MAXQ);
      measure(per_query, busy_share);
      $display("tb_attn: k=16 C=64 partial %0d: %0.2f cycles a query (target 16)", partial,
               per_query);
      if (per_query > 16.0) begin
        errors++;
        $display("FAIL query rate at k=16 misses one query per 16 cycles");
      end
    end
    partial = 1'b0;
    run_job("rate", 2, 6, 3, BIAS_EN, MODE_FULL, MAXQ);
    measure(per_query, busy_share);
    $display("tb_attn: k=32 C=64: %0.2f cycles a query, MAC lanes busy %0.1f %% (target 75)",
             per_query, 100.0 * busy_share);
    if (busy_share < 0.75) begin
      errors++;
      $display("FAIL MAC lanes busy below 75 %% at k=32");
    end

    // A bias entry out of range gives one error pulse
    if (BIAS_EN) begin
      int pulses;
      make_bias(1'b1);
      bias_bits[5][3] = 32'h7f80_0000;
      bias_bits[9][7] = 32'h7fc0_0000;
      start_job(0, 6, 1, 1'b1);
      pulses = 0;
      repeat (100) begin
        @(negedge clk);
        pulses += int'(err_valid);
      end
      if (pulses != 0) begin
        errors++;
        $display("FAIL %0d error pulses for bad entries of unused heads", pulses);
      end
      bias_bits[3][0] = 32'h7180_0000;
      start_job(0, 6, 1, 1'b1);
      pulses = 0;
      repeat (100) begin
        @(negedge clk);
        pulses += int'(err_valid);
      end
      if (pulses != 1) begin
        errors++;
        $display("FAIL %0d error pulses for a bias of 2^100", pulses);
      end else begin
        $display("tb_attn: bias of 2^100 refused");
      end
      make_bias(1'b0);
    end

    $display("tb_attn: %0d channels checked", checked);
    if (errors != 0) $error("tb_attn: %0d failures", errors);
    else $display("tb_attn: PASS");
    $finish;
  end

endmodule
