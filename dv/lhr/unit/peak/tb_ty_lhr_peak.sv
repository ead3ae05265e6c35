// Peak detection unit testbench

module tb_ty_lhr_peak;
  import ty_lhr_pkg::*;

  localparam int unsigned PASS_BUDGET = 4096 + 64;
  localparam int unsigned FIRST_WORD_LIMIT = 32;
  localparam int unsigned QUIET_LIMIT = 64;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = !i_clk;

  logic [TAPS-1:0][WEIGHT_W-1:0] weight = '0;
  logic [THR_K_W-1:0] thr_k = '0;
  logic [THR_FLOOR_W-1:0] thr_floor = '0;
  logic [2:0] num_returns = 3'd4;
  logic stop = 1'b0;
  logic halt_directed = 1'b0;
  logic halt_noise = 1'b0;
  logic halted;
  logic meta_valid = 1'b0;
  logic meta_ready;
  logic [LANE_CHANNELS-1:0][TOTAL_W-1:0] total = '0;
  logic word_valid = 1'b0;
  logic word_ready;
  logic [HIST_WORD_W-1:0] word = '0;
  logic ret_valid;
  logic ret_ready = 1'b0;
  ret_t ret;
  logic busy;

  assign halted = halt_directed || halt_noise;

  ty_lhr_peak u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_weight     (weight),
      .i_thr_k      (thr_k),
      .i_thr_floor  (thr_floor),
      .i_num_returns(num_returns),
      .i_stop       (stop),
      .i_halted     (halted),
      .i_meta_valid (meta_valid),
      .o_meta_ready (meta_ready),
      .i_total      (total),
      .i_word_valid (word_valid),
      .o_word_ready (word_ready),
      .i_word       (word),
      .o_ret_valid  (ret_valid),
      .i_ret_ready  (ret_ready),
      .o_ret        (ret),
      .o_busy       (busy)
  );

  // Knobs
  int unsigned word_pct = 100;
  int unsigned ret_pct = 100;
  bit ret_blocked = 1'b0;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned passes_done = 0;
  int unsigned returns_seen = 0;
  int unsigned stall_cycles = 0;
  int unsigned worst_pass = 0;
  int unsigned worst_first = 0;

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 50) $error("cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge i_clk) cycle <= cycle + 1;

  // Move just past a rising edge, where driving the inputs races nothing
  task automatic step(int unsigned cycles);
    repeat (cycles) @(posedge i_clk);
    #1;
  endtask

  // ---------------------------------------------------------------- reference
  typedef int unsigned hist_t[LANE_CHANNELS][BINS];

  hist_t hist;
  ret_t  expect_q[$];

  function automatic longint unsigned isqrt(longint unsigned value);
    longint unsigned root;
    root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  function automatic longint unsigned threshold(int unsigned channel_total);
    longint unsigned ambient;
    longint unsigned weight_sum;
    longint unsigned filtered;
    ambient = channel_total >> 4;
    weight_sum = 0;
    for (int tap = 0; tap < TAPS; tap++) weight_sum += weight[tap];
    filtered = (ambient * weight_sum) >> 6;
    return filtered + ((longint'(thr_k) * isqrt(filtered)) >> 4) + thr_floor;
  endfunction

  function automatic longint unsigned filter(int unsigned channel, int bin);
    longint unsigned sum = 0;
    for (int tap = 0; tap < TAPS; tap++) begin
      int source;
      source = bin + tap - TAP_HALF;
      if (source >= 0 && source < BINS) sum += longint'(weight[tap]) * hist[channel][source];
    end
    return sum;
  endfunction

  // Queue the returns and the end mark that a pass must give
  task automatic expect_pass(input int unsigned totals[LANE_CHANNELS], output int unsigned peaks);
    peaks = 0;
    for (int channel = 0; channel < LANE_CHANNELS; channel++) begin
      longint unsigned f[BINS+2];
      longint unsigned thr;
      int found[$];
      int strongest[$];
      int picked[$];
      thr = threshold(totals[channel]);
      for (int bin = -1; bin <= int'(BINS); bin++) f[bin+1] = filter(channel, bin);
      for (int bin = 0; bin < BINS; bin++) begin
        if (f[bin] < f[bin+1] && f[bin+1] >= f[bin+2] && f[bin+1] > thr) found.push_back(bin);
      end
      peaks += found.size();

      // Order by strength, then bin
      strongest = found;
      for (int i = 1; i < strongest.size(); i++) begin
        for (int j = i; j > 0; j--) begin
          int a;
          int b;
          a = strongest[j-1];
          b = strongest[j];
          if (f[b+1] > f[a+1] || (f[b+1] == f[a+1] && b < a)) begin
            strongest[j-1] = b;
            strongest[j]   = a;
          end
        end
      end
      while (strongest.size() > int'(num_returns)) void'(strongest.pop_back());

      // Send in bin order with the strength rank
      for (int bin = 0; bin < BINS; bin++) begin
        for (int rank = 0; rank < strongest.size(); rank++) begin
          if (strongest[rank] == bin) begin
            ret_t item;
            item = '0;
            item.channel = LANE_CH_W'(channel);
            item.rank = RETURNS_W'(rank);
            item.bin = BIN_W'(bin);
            item.f_prev = FILT_W'(f[bin]);
            item.f_peak = FILT_W'(f[bin+1]);
            item.f_next = FILT_W'(f[bin+2]);
            item.count = COUNT_W'(hist[channel][bin]);
            expect_q.push_back(item);
          end
        end
      end
    end
    begin
      ret_t mark;
      mark = '0;
      mark.end_mark = 1'b1;
      expect_q.push_back(mark);
    end
  endtask

  // ---------------------------------------------------------------- returns
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_ready <= 1'b0;
    end else begin
      if (ret_valid && ret_ready) begin
        checks++;
        if (expect_q.size() == 0) begin
          fail($sformatf("unexpected return %p", ret));
        end else begin
          ret_t want;
          want = expect_q.pop_front();
          if (ret !== want) fail($sformatf("return %p, expected %p", ret, want));
          if (ret.end_mark) passes_done++;
          else returns_seen++;
        end
      end
      ret_ready <= !ret_blocked && chance(ret_pct);
    end
  end

  // Count the cycles in which the lane holds back a waiting word
  always @(posedge i_clk) begin
    if (i_rst_n && word_valid && !word_ready) stall_cycles++;
  end

  // ---------------------------------------------------------------- histograms
  function automatic int unsigned clamp_count(longint value);
    return (value > COUNT_MAX) ? COUNT_MAX : int'(value);
  endfunction

  function automatic void clear_hist();
    for (int channel = 0; channel < LANE_CHANNELS; channel++) begin
      for (int bin = 0; bin < BINS; bin++) hist[channel][bin] = 0;
    end
  endfunction

  // Add a Gaussian pulse of the given width in tenths of a bin
  function automatic void add_pulse(int channel, int centre, int height, int sigma_tenths);
    for (int offset = -8; offset <= 8; offset++) begin
      int  bin;
      real sigma;
      real value;
      bin   = centre + offset;
      sigma = real'(sigma_tenths) / 10.0;
      value = real'(height) * $exp(-real'(offset * offset) / (2.0 * sigma * sigma));
      if (bin >= 0 && bin < BINS)
        hist[channel][bin] = clamp_count(longint'(hist[channel][bin]) + longint'(value + 0.5));
    end
  endfunction

  // Ambient photons and a few pulses, some at the edges
  function automatic void scene_hist(int unsigned ambient_mean);
    int seed;
    seed = $urandom;
    clear_hist();
    for (int channel = 0; channel < LANE_CHANNELS; channel++) begin
      int pulses;
      for (int bin = 0; bin < BINS; bin++) begin
        hist[channel][bin] = clamp_count($dist_poisson(seed, ambient_mean));
      end
      pulses = $urandom % 7;
      for (int pulse = 0; pulse < pulses; pulse++) begin
        int centre;
        case ($urandom % 6)
          0: centre = $urandom % 4;
          1: centre = BINS - 1 - ($urandom % 4);
          default: centre = $urandom % BINS;
        endcase
        add_pulse(channel, centre, 10 + $urandom % 400, 5 + $urandom % 16);
      end
    end
  endfunction

  function automatic void uniform_hist(int unsigned max_count);
    for (int channel = 0; channel < LANE_CHANNELS; channel++) begin
      for (int bin = 0; bin < BINS; bin++) hist[channel][bin] = $urandom % (max_count + 1);
    end
  endfunction

  function automatic void hist_totals(output int unsigned totals[LANE_CHANNELS]);
    for (int channel = 0; channel < LANE_CHANNELS; channel++) begin
      longint sum = 0;
      for (int bin = 0; bin < BINS; bin++) sum += hist[channel][bin];
      totals[channel] = (sum > 64'((1 << TOTAL_W) - 1)) ? (1 << TOTAL_W) - 1 : int'(sum);
    end
  endfunction

  function automatic void random_config();
    for (int tap = 0; tap < TAPS; tap++) weight[tap] = WEIGHT_W'($urandom);
    thr_k = THR_K_W'($urandom);
    thr_floor = THR_FLOOR_W'($urandom % 2000);
    num_returns = 3'(1 + $urandom % RETURNS);
  endfunction

  // Weights shaped like a pulse of about one bin
  function automatic void matched_config();
    weight = {8'd10, 8'd60, 8'd180, 8'd255, 8'd180, 8'd60, 8'd10};
    thr_k = 8'd48;
    thr_floor = 16'd200;
    num_returns = 3'd4;
  endfunction

  // ---------------------------------------------------------------- pass driver
  bit force_totals = 1'b0;
  bit abort_pass = 1'b0;
  logic [TAPS*WEIGHT_W+THR_K_W+THR_FLOOR_W+2:0] last_config = '0;
  int unsigned forced_totals[LANE_CHANNELS];
  int unsigned pass_first_valid;
  int unsigned pass_last_take;
  int unsigned pass_meta_offer;
  int unsigned pass_meta_take;
  int unsigned pass_first_take;

  // Offer the totals, then stream the words with random gaps. Handshakes are sampled at
  // the falling edge, where the DUT's outputs are settled in every simulator.
  task automatic drive_pass(input int unsigned totals[LANE_CHANNELS], input int unsigned words);
    for (int channel = 0; channel < LANE_CHANNELS; channel++)
      total[channel] = TOTAL_W'(totals[channel]);
    meta_valid = 1'b1;
    @(negedge i_clk);
    pass_meta_offer = cycle;
    while (!meta_ready && !abort_pass) @(negedge i_clk);
    pass_meta_take = cycle;
    step(1);
    meta_valid = 1'b0;
    for (int address = 0; address < int'(words) && !abort_pass; address++) begin
      logic [HIST_WORD_W-1:0] data;
      for (int slot = 0; slot < WORD_BINS; slot++) begin
        data[COUNT_W*slot+:COUNT_W] = COUNT_W'(hist[address/256][(address%256)*WORD_BINS+slot]);
      end
      while (!chance(word_pct)) step(1);
      word_valid = 1'b1;
      word = data;
      @(negedge i_clk);
      if (address == 0) pass_first_valid = cycle;
      while (!word_ready && !abort_pass) @(negedge i_clk);
      if (address == 0) pass_first_take = cycle;
      pass_last_take = cycle;
      step(1);
      word_valid = 1'b0;
    end
  endtask

  // Run one pass to its end mark and check its timing
  task automatic run_pass(string name, bit budget_check = 1'b0, bit random_totals = 1'b0,
                          int min_peaks = 0, int max_peaks = -1);
    int unsigned totals[LANE_CHANNELS];
    int unsigned peaks;
    // Give a new configuration time to reach the lane's copies, as ENABLE does
    if ({weight, thr_k, thr_floor, num_returns} != last_config) begin
      last_config = {weight, thr_k, thr_floor, num_returns};
      step(4);
    end
    hist_totals(totals);
    if (force_totals) totals = forced_totals;
    if (random_totals && $urandom % 4 == 0) begin
      for (int channel = 0; channel < LANE_CHANNELS; channel++)
      totals[channel] = $urandom % (1 << TOTAL_W);
    end
    expect_pass(totals, peaks);
    checks++;
    if (int'(peaks) < min_peaks || (max_peaks >= 0 && int'(peaks) > max_peaks)) begin
      fail($sformatf("%s: the reference finds %0d peaks", name, peaks));
    end
    drive_pass(totals, HIST_WORDS);
    if (abort_pass) return;
    begin
      int unsigned span;
      int unsigned first;
      span  = pass_last_take - pass_first_valid + 1;
      first = pass_first_take - pass_meta_take;
      if (first > worst_first) worst_first = first;
      if (budget_check) begin
        checks++;
        if (span > worst_pass) worst_pass = span;
        if (span > PASS_BUDGET) fail($sformatf("%s: pass took %0d cycles", name, span));
        if (first > FIRST_WORD_LIMIT)
          fail($sformatf("%s: first word %0d cycles after the totals", name, first));
      end
      $display("tb_ty_lhr_peak: %s, %0d peaks, first word after %0d cycles, words in %0d cycles",
               name, peaks, first, span);
    end
  endtask

  // Wait until every expected return has arrived and the lane is idle
  task automatic wait_quiet(string name);
    int unsigned waited = 0;
    while ((expect_q.size() != 0 || busy) && waited < 200000) begin
      step(1);
      waited++;
    end
    checks++;
    if (expect_q.size() != 0) fail($sformatf("%s: %0d returns missing", name, expect_q.size()));
    if (busy) fail($sformatf("%s: lane still busy", name));
    step(3);
  endtask

  // ---------------------------------------------------------------- directed histograms
  // Single-bin spikes at both ends of every channel
  function automatic void edge_hist();
    clear_hist();
    for (int channel = 0; channel < LANE_CHANNELS; channel++) begin
      hist[channel][0] = 300 + 10 * channel;
      hist[channel][BINS-1] = 250 + 20 * channel;
      hist[channel][1] = channel;
      hist[channel][BINS-2] = 2 * channel;
    end
  endfunction

  // More spikes than returns, some of equal height
  function automatic void many_hist();
    clear_hist();
    for (int channel = 0; channel < LANE_CHANNELS; channel++) begin
      for (int spike = 0; spike < 12; spike++) begin
        hist[channel][40+80*spike+channel] = (channel == 1) ? 500 : 100 + 37 * ((spike * 5) % 12);
      end
    end
  endfunction

  // Flat tops of several lengths, one channel empty
  function automatic void plateau_hist();
    clear_hist();
    for (int bin = 100; bin < 140; bin++) hist[0][bin] = 200;
    for (int bin = 500; bin < 503; bin++) hist[0][bin] = 300;
    for (int bin = BINS - 20; bin < BINS; bin++) hist[1][bin] = 150;
    for (int bin = 0; bin < 10; bin++) hist[3][bin] = 400;
  endfunction

  function automatic void full_hist();
    for (int channel = 0; channel < LANE_CHANNELS; channel++) begin
      for (int bin = 0; bin < BINS; bin++) hist[channel][bin] = COUNT_MAX;
    end
    hist[2][512] = COUNT_MAX - 1;
    hist[3][0]   = 0;
  endfunction

  // ---------------------------------------------------------------- main
  initial begin
    int unsigned random_passes;
    if (!$value$plusargs("passes=%d", random_passes)) random_passes = 12;
    matched_config();
    step(4);
    i_rst_n = 1'b1;
    step(1);

    // Budget at full rate
    $display("tb_ty_lhr_peak: full-rate passes");
    scene_hist(1);
    run_pass("scene at full rate", 1'b1);
    scene_hist(2);
    begin
      int unsigned last_take;
      last_take = pass_last_take;
      run_pass("back-to-back scene", 1'b1);
      $display("tb_ty_lhr_peak: totals of the next pass taken %0d cycles after the last word",
               pass_meta_take - last_take);
    end
    wait_quiet("full rate");

    // Directed histograms
    $display("tb_ty_lhr_peak: directed passes");
    edge_hist();
    run_pass("peaks at bins 0 and 1023", 1'b1, 1'b0, 8, 8);
    wait_quiet("edges");
    weight = {8'd0, 8'd0, 8'd0, 8'd1, 8'd0, 8'd0, 8'd0};
    thr_floor = '0;
    thr_k = '0;
    edge_hist();
    run_pass("edges through a one-tap filter", 1'b1, 1'b0, 8, 8);
    wait_quiet("one tap");
    for (int returns = 1; returns <= RETURNS; returns++) begin
      matched_config();
      num_returns = 3'(returns);
      many_hist();
      run_pass($sformatf("more peaks than %0d returns, some equal", returns), 1'b1, 1'b0, 48, 48);
      wait_quiet("many peaks");
    end
    weight = {8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    thr_k = '0;
    thr_floor = 16'd10;
    num_returns = 3'd4;
    plateau_hist();
    run_pass("plateaus and an empty channel", 1'b1, 1'b0, 4, 4);
    wait_quiet("plateau");
    matched_config();
    thr_floor = 16'hFFFF;
    uniform_hist(8);
    run_pass("threshold above every peak", 1'b1, 1'b0, 0, 0);
    wait_quiet("no peak");
    weight = '1;
    thr_k = '1;
    thr_floor = 16'd1000;
    full_hist();
    force_totals  = 1'b1;
    forced_totals = '{default: 0};
    run_pass("saturated counts and weights", 1'b1, 1'b0, 5, 5);
    wait_quiet("saturated");
    thr_floor = '1;
    forced_totals = '{default: (1 << TOTAL_W) - 1};
    run_pass("largest threshold", 1'b1, 1'b0, 0, 0);
    wait_quiet("largest threshold");

    // Spikes one below, at and one above each channel's threshold, through a one-tap filter
    for (int trial = 0; trial < 4; trial++) begin
      weight = {8'd0, 8'd0, 8'd0, 8'd1, 8'd0, 8'd0, 8'd0};
      thr_k = THR_K_W'($urandom);
      thr_floor = THR_FLOOR_W'($urandom % 64);
      clear_hist();
      for (int channel = 0; channel < LANE_CHANNELS; channel++) begin
        longint unsigned thr;
        forced_totals[channel] = (trial == 0) ? (1 << TOTAL_W) - 1 - channel : $urandom % (1 << TOTAL_W);
        thr = threshold(forced_totals[channel]);
        if (thr + 1 > COUNT_MAX) begin
          forced_totals[channel] = $urandom % (1 << 16);
          thr = threshold(forced_totals[channel]);
        end
        hist[channel][100] = int'(thr) - 1;
        hist[channel][300] = int'(thr);
        hist[channel][500] = int'(thr) + 1;
      end
      run_pass($sformatf("threshold edges %0d", trial), 1'b1, 1'b0, 4, 4);
      wait_quiet("threshold edges");
    end
    force_totals = 1'b0;

    // Random scenes, weights and rates
    $display("tb_ty_lhr_peak: random passes");
    for (int pass = 0; pass < int'(random_passes); pass++) begin
      if (pass % 3 == 0) random_config();
      else matched_config();
      word_pct = 40 + $urandom % 61;
      ret_pct  = 20 + $urandom % 81;
      if (pass % 4 == 3) uniform_hist(COUNT_MAX);
      else if (pass % 4 == 2) uniform_hist(8);
      else scene_hist($urandom % 4);
      noise_on = (pass % 3 == 1);
      run_pass($sformatf("random %0d", pass), 1'b0, 1'b1);
      noise_on = 1'b0;
      wait_quiet("random");
    end

    // Return FIFO blocked over several channels
    $display("tb_ty_lhr_peak: backpressure");
    matched_config();
    word_pct = 100;
    ret_pct  = 100;
    many_hist();
    begin
      int unsigned stalls_before;
      stalls_before = stall_cycles;
      ret_blocked   = 1'b1;
      fork
        run_pass("returns blocked");
        begin
          step(5000);
          ret_blocked = 1'b0;
        end
      join
      checks++;
      if (stall_cycles - stalls_before < 1000)
        fail($sformatf(
             "blocked returns stalled the lane only %0d cycles", stall_cycles - stalls_before));
    end
    wait_quiet("blocked");

    // Halt in mid-pass
    $display("tb_ty_lhr_peak: halt");
    scene_hist(2);
    fork
      run_pass("halted in mid-pass");
      begin
        step(1500);
        halt_directed = 1'b1;
        step(300);
        halt_directed = 1'b0;
      end
    join
    wait_quiet("halt");

    // Stops at the start, in mid-pass, on the last words and with the returns blocked,
    // each followed by a clean pass
    $display("tb_ty_lhr_peak: stop");
    for (int trial = 0; trial < 6; trial++) begin
      int unsigned stop_at;
      case (trial)
        0: stop_at = 3;
        1: stop_at = 12;
        2: stop_at = 2100;
        3: stop_at = 4105;
        4: stop_at = 4118;
        default: stop_at = 1 + $urandom % 4200;
      endcase
      scene_hist(3);
      ret_blocked = trial >= 4;
      fork
        run_pass($sformatf("stopped after %0d cycles", stop_at));
        begin
          step(stop_at);
          stop = 1'b1;
          abort_pass = 1'b1;
          step(1);
          stop = 1'b0;
        end
      join
      abort_pass = 1'b0;
      step(1);
      expect_q.delete();
      ret_blocked = 1'b0;
      @(negedge i_clk);
      checks++;
      if (busy || ret_valid) fail($sformatf("lane not idle after a stop at %0d", stop_at));
      repeat (QUIET_LIMIT) begin
        @(negedge i_clk);
        if (ret_valid) fail("return after stop");
      end
      step(1);
      scene_hist(1);
      run_pass("after stop", 1'b1);
      wait_quiet("after stop");
    end

    // Reset in mid-pass, then totals in the first cycle after it
    $display("tb_ty_lhr_peak: reset");
    scene_hist(2);
    fork
      run_pass("reset");
      begin
        step(3000);
        i_rst_n = 1'b0;
        abort_pass = 1'b1;
      end
    join
    abort_pass = 1'b0;
    step(1);
    expect_q.delete();
    step(1);
    @(negedge i_clk);
    checks++;
    if (busy || ret_valid || word_ready) fail("lane not quiet in reset");

    // Offer totals in reset, where the ready may be high, and check that they leave nothing
    for (int channel = 0; channel < LANE_CHANNELS; channel++) total[channel] = TOTAL_W'($urandom);
    meta_valid = 1'b1;
    step(1);
    meta_valid = 1'b0;
    checks++;
    if (busy || ret_valid || word_ready) fail("totals offered in reset left the lane busy");
    scene_hist(1);
    i_rst_n = 1'b1;
    run_pass("first cycle after reset", 1'b1);
    checks++;
    if (pass_meta_take != pass_meta_offer) begin
      fail($sformatf("totals taken %0d cycles after reset", pass_meta_take - pass_meta_offer));
    end
    wait_quiet("after reset");

    $display(
        "tb_ty_lhr_peak: %0d passes, %0d returns, %0d stall cycles, worst pass %0d cycles, worst first word %0d",
        passes_done, returns_seen, stall_cycles, worst_pass, worst_first);
    if (errors != 0) $error("tb_ty_lhr_peak: FAIL, %0d errors in %0d checks", errors, checks);
    else $display("tb_ty_lhr_peak: PASS, %0d checks", checks);
    $finish;
  end

  // Cycle watchdog for the whole run
  initial begin
    repeat (3000000) @(posedge i_clk);
    $error("tb_ty_lhr_peak: watchdog expired");
    $finish;
  end

  // Short random halts while noise is on
  bit noise_on = 1'b0;

  initial begin
    forever begin
      step(1);
      if (noise_on && chance(2)) begin
        halt_noise = 1'b1;
        step(1 + $urandom % 20);
        halt_noise = 1'b0;
      end
    end
  end

  // No word taken and nothing offered while halted
  logic halted_q = 1'b0;

  always @(posedge i_clk) begin
    halted_q <= halted;
    if (i_rst_n && halted && halted_q) begin
      checks++;
      if (word_ready || meta_ready) fail("lane takes input while halted");
    end
  end

  a_reset_quiet :
  assert property (@(posedge i_clk) disable iff (cycle < 2) !i_rst_n && $past(
      !i_rst_n
  ) |-> !ret_valid && !word_ready && !busy);

endmodule
