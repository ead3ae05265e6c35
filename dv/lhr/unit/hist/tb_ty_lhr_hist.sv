// Histogram buffer testbench

module tb_ty_lhr_hist;
  import ty_lhr_pkg::*;

  localparam int unsigned LANE_BINS = LANE_CHANNELS * BINS;
  localparam int unsigned BUF_W = $clog2(BUFFERS);
  localparam int unsigned MAX_COUNT = 1023;

  // Limits of the interface specification
  localparam int unsigned CLEAR_LIMIT = 1100;
  localparam int unsigned PASS_LIMIT = 4160;

  // Ingest presents the last event of a column to the histogram two cycles after the event
  // and marks the buffer FREE one cycle after pass_done, so a column's COLUMN beat lies one
  // cycle before its last increment here and its FREE one cycle after pass_done. Ingest also
  // starts a pass two cycles after it sees the buffer drained, where this bench starts it at
  // once: one for the registered metadata offer and one for the registered pass start.
  localparam int unsigned INGEST_FRONT = 1;
  localparam int unsigned INGEST_BACK = 1;
  localparam int unsigned INGEST_START = 2;

  // Cycles from the last increment of a buffer to its drain report
  localparam int unsigned IDLE_LIMIT = 8;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_BIN_A_CYCLE
  } ready_mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [LANES-1:0] inc_valid = '0;
  logic [BUF_W-1:0] inc_buf = '0;
  logic [LANES-1:0][LANE_BIN_W-1:0] inc_bin = '0;
  logic accum_start = 1'b0;
  logic [BUF_W-1:0] accum_buf = '0;
  logic [BUFFERS-1:0] accum_idle;
  logic [BUFFERS-1:0][CHANNELS-1:0] sat;
  logic clear_start = 1'b0;
  logic clearing;
  logic pass_start = 1'b0;
  logic [BUF_W-1:0] pass_buf = '0;
  logic pass_abort = 1'b0;
  logic pass_done;
  logic [LANES-1:0] word_valid;
  logic [LANES-1:0] word_ready = '0;
  logic [LANES-1:0][HIST_WORD_W-1:0] word;

  // Reference counts and saturation flags
  int unsigned ref_count[LANES][BUFFERS][LANE_BINS];
  bit ref_sat[BUFFERS][CHANNELS];
  logic [HIST_WORD_W-1:0] expect_q[LANES][$];

  // Buffer hand-over as ingest would run it
  bit buf_free[BUFFERS];
  int pending_q[$];
  longint pending_at[$];
  bit pass_running = 1'b0;
  int pass_buffer = 0;
  longint pass_start_at = 0;
  longint last_inc_at[BUFFERS];
  longint closed_at[BUFFERS];
  bit drained[BUFFERS];

  ready_mode_e ready_mode = READY_ALWAYS;
  int ready_pct = 100;
  int ready_wait[LANES];
  bit took[LANES];
  int reset_edges = 0;

  longint cycle = 0;
  int errors = 0;
  longint words_checked = 0;
  longint increments = 0;
  int passes = 0;
  int worst_pass = 0;
  int worst_column = 0;
  int worst_idle = 0;
  int column_gaps = 0;

  always #1 clk = ~clk;

  ty_lhr_hist u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_inc_valid  (inc_valid),
      .i_inc_buf    (inc_buf),
      .i_inc_bin    (inc_bin),
      .i_accum_start(accum_start),
      .i_accum_buf  (accum_buf),
      .o_accum_idle (accum_idle),
      .o_sat        (sat),
      .i_clear_start(clear_start),
      .o_clearing   (clearing),
      .i_pass_start (pass_start),
      .i_pass_buf   (pass_buf),
      .i_pass_abort (pass_abort),
      .o_pass_done  (pass_done),
      .o_word_valid (word_valid),
      .i_word_ready (word_ready),
      .o_word       (word)
  );

  // Build word w of a lane's buffer from the reference
  function automatic logic [HIST_WORD_W-1:0] ref_word(int lane, int buffer, int w);
    logic [HIST_WORD_W-1:0] value;
    for (int j = 0; j < WORD_BINS; j++) begin
      value[j*COUNT_W+:COUNT_W] = COUNT_W'(ref_count[lane][buffer][w*WORD_BINS+j]);
    end
    return value;
  endfunction

  // Add one event to the reference
  function automatic void ref_inc(int lane, int buffer, int bin);
    if (ref_count[lane][buffer][bin] == MAX_COUNT) begin
      ref_sat[buffer][lane*LANE_CHANNELS+bin/BINS] = 1'b1;
    end else begin
      ref_count[lane][buffer][bin]++;
    end
  endfunction

  function automatic void ref_zero(int buffer);
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < LANE_BINS; b++) ref_count[l][buffer][b] = 0;
    end
  endfunction

  // Score every word of the stream in order
  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges > 0 && (|word_valid || clearing || pass_done)) begin
      errors++;
      $display("cycle %0d: output high in reset", cycle);
    end
    // A word offered in the cycle of an abort is not scored. The peak lanes have seen the stop
    // in the cycle before and take nothing.
    for (int l = 0; l < LANES; l++) begin
      took[l] = rst_n && !pass_abort && word_valid[l] && word_ready[l];
    end
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (took[l]) begin
          if (expect_q[l].size() == 0) begin
            errors++;
            $display("cycle %0d: lane %0d word with no pass", cycle, l);
          end else begin
            logic [HIST_WORD_W-1:0] expected;
            expected = expect_q[l].pop_front();
            if (word[l] !== expected) begin
              errors++;
              if (errors < 50) begin
                $display("cycle %0d: lane %0d word %0d got %h expected %h", cycle, l,
                         HIST_WORDS - 1 - expect_q[l].size(), word[l], expected);
              end
            end
            words_checked++;
          end
        end
      end
    end
  end

  // Start the oldest closed buffer's pass once its increments have drained, and free it
  // when the pass reports its last zero
  always @(negedge clk) begin
    pass_start = 1'b0;
    if (!rst_n) begin
      pass_running = 1'b0;
    end else begin
      if (pass_done && !pass_running) begin
        errors++;
        $display("cycle %0d: pass_done with no pass", cycle);
      end
      if (pass_running && pass_done) begin
        int pass_cycles;
        int column_cycles;
        pass_cycles = int'(cycle - pass_start_at);
        column_cycles = int'(cycle - last_inc_at[pass_buffer]) + INGEST_FRONT + INGEST_BACK +
            INGEST_START;
        if (ready_mode == READY_BIN_A_CYCLE) begin
          if (pass_cycles > worst_pass) worst_pass = pass_cycles;
          if (column_cycles > worst_column) worst_column = column_cycles;
          if (column_cycles > PASS_LIMIT) begin
            errors++;
            $display("cycle %0d: buffer %0d free %0d cycles after its COLUMN beat", cycle,
                     pass_buffer, column_cycles);
          end
        end
        pass_running = 1'b0;
        buf_free[pass_buffer] = 1'b1;
        passes++;
      end
      for (int b = 0; b < BUFFERS; b++) begin
        if (!drained[b] && closed_at[b] < cycle) begin
          if (accum_idle[b]) begin
            drained[b] = 1'b1;
            if (cycle - closed_at[b] + 1 > worst_idle) worst_idle = int'(cycle - closed_at[b] + 1);
          end else if (cycle - closed_at[b] + 1 > IDLE_LIMIT) begin
            errors++;
            drained[b] = 1'b1;
            $display("cycle %0d: buffer %0d not drained %0d cycles after its last increment",
                     cycle, b, cycle - closed_at[b] + 1);
          end
        end
      end
      if (!pass_running && pending_q.size() != 0 && pending_at[0] < cycle) begin
        int b;
        b = pending_q[0];
        if (accum_idle[b]) begin
          void'(pending_q.pop_front());
          void'(pending_at.pop_front());
          for (int c = 0; c < CHANNELS; c++) begin
            if (sat[b][c] !== ref_sat[b][c]) begin
              errors++;
              $display("cycle %0d: buffer %0d channel %0d saturated %b, expected %b", cycle, b, c,
                       sat[b][c], ref_sat[b][c]);
            end
          end
          for (int l = 0; l < LANES; l++) begin
            for (int w = 0; w < HIST_WORDS; w++) expect_q[l].push_back(ref_word(l, b, w));
          end
          ref_zero(b);
          pass_start    = 1'b1;
          pass_buf      = BUF_W'(b);
          pass_running  = 1'b1;
          pass_buffer   = b;
          pass_start_at = cycle;
        end
      end
    end
  end

  // Drive the word ready of each lane
  always @(negedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      case (ready_mode)
        READY_ALWAYS: word_ready[l] = 1'b1;
        READY_RANDOM: word_ready[l] = $urandom_range(99) < ready_pct;
        default: begin
          // Take a word, then spend three more cycles on its bins
          if (took[l]) ready_wait[l] = WORD_BINS - 1;
          else if (ready_wait[l] > 0) ready_wait[l]--;
          word_ready[l] = ready_wait[l] == 0;
        end
      endcase
    end
  end

  // Reset and clear both buffers, with the clear pass started in the first cycle after reset
  task automatic reset_and_clear();
    @(negedge clk);
    rst_n = 1'b0;
    inc_valid = '0;
    accum_start = 1'b0;
    clear_start = 1'b0;
    pass_abort = 1'b0;
    pending_q.delete();
    pending_at.delete();
    for (int l = 0; l < LANES; l++) expect_q[l].delete();
    for (int b = 0; b < BUFFERS; b++) drained[b] = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_clear();
  endtask

  task automatic run_clear();
    longint started;
    clear_start = 1'b1;
    started = cycle;
    @(negedge clk);
    clear_start = 1'b0;
    if (!clearing) begin
      errors++;
      $display("cycle %0d: clear pass did not start", cycle);
    end
    while (clearing) @(negedge clk);
    if (cycle - started > CLEAR_LIMIT) begin
      errors++;
      $display("cycle %0d: clear pass took %0d cycles", cycle, cycle - started);
    end
    for (int b = 0; b < BUFFERS; b++) begin
      ref_zero(b);
      buf_free[b] = 1'b1;
      for (int c = 0; c < CHANNELS; c++) ref_sat[b][c] = 1'b0;
    end
  endtask

  // Make a buffer ACCUM, waiting for it to be FREE as ingest would
  task automatic open_buffer(int b);
    bit waited;
    waited = 1'b0;
    inc_valid = '0;
    while (!buf_free[b]) begin
      waited = 1'b1;
      @(negedge clk);
    end
    if (waited) column_gaps++;
    buf_free[b] = 1'b0;
    accum_start = 1'b1;
    accum_buf   = BUF_W'(b);
    for (int c = 0; c < CHANNELS; c++) ref_sat[b][c] = 1'b0;
  endtask

  // Close a buffer: its pass may start from the next cycle on
  task automatic close_buffer(int b);
    pending_q.push_back(b);
    pending_at.push_back(cycle);
    closed_at[b] = cycle;
    drained[b]   = 1'b0;
  endtask

  // Present one cycle of increments, one bin a lane or none
  task automatic drive(int b, int lane_bin[LANES], bit valid[LANES]);
    inc_buf = BUF_W'(b);
    for (int l = 0; l < LANES; l++) begin
      inc_valid[l] = valid[l];
      inc_bin[l]   = LANE_BIN_W'(lane_bin[l]);
      if (valid[l]) begin
        ref_inc(l, b, lane_bin[l]);
        increments++;
        last_inc_at[b] = cycle;
      end
    end
    @(negedge clk);
    accum_start = 1'b0;
    inc_valid   = '0;
  endtask

  task automatic idle_cycles(int n);
    inc_valid = '0;
    repeat (n) begin
      @(negedge clk);
      accum_start = 1'b0;
    end
  endtask

  // Wait for every pass to finish and every word to arrive
  task automatic drain();
    int guard;
    bit busy;
    guard = 0;
    inc_valid = '0;
    do begin
      @(negedge clk);
      accum_start = 1'b0;
      busy = pass_running || pending_q.size() != 0;
      for (int l = 0; l < LANES; l++) busy = busy || expect_q[l].size() != 0;
      guard++;
    end while (busy && guard < 100000);
    if (busy) begin
      errors++;
      $display("cycle %0d: passes never finished", cycle);
    end
  endtask

  // Pass a buffer with nothing new in it
  task automatic pass_buffer_now(int b);
    open_buffer(b);
    @(negedge clk);
    accum_start = 1'b0;
    close_buffer(b);
    drain();
  endtask

  // Same bin and same word at a fixed distance, all lanes, one buffer
  task automatic forward_distances(int b);
    int lane_bin[LANES];
    bit valid[LANES];
    for (int d = 0; d <= 6; d++) begin
      open_buffer(b);
      // Same bin, then the four bins of one word in turn, then two words of one channel
      for (int pattern = 0; pattern < 3; pattern++) begin
        for (int k = 0; k < 24; k++) begin
          for (int l = 0; l < LANES; l++) begin
            int channel;
            int base;
            channel = (l + d + pattern) % LANE_CHANNELS;
            base = channel * BINS + 4 * (37 * l + 9 * d + 3 * pattern);
            valid[l] = 1'b1;
            case (pattern)
              0: lane_bin[l] = base + 1;
              1: lane_bin[l] = base + k % WORD_BINS;
              default: lane_bin[l] = base + (k % 2) * WORD_BINS + k % 3;
            endcase
          end
          drive(b, lane_bin, valid);
          idle_cycles(d);
        end
      end
      // Lanes at different distances at once
      for (int k = 0; k < 40; k++) begin
        for (int l = 0; l < LANES; l++) begin
          valid[l] = (k % (1 + (d + l) % 7)) == 0;
          lane_bin[l] = 2 * BINS + 64 + 4 * d + (k % 5 == 0 ? 2 : 0);
        end
        drive(b, lane_bin, valid);
      end
      close_buffer(b);
      drain();
    end
  endtask

  // Random increments on a few words with random gaps
  task automatic random_storm(int b, int cycles, int words);
    int lane_bin[LANES];
    bit valid[LANES];
    int word_base[LANES];
    open_buffer(b);
    for (int l = 0; l < LANES; l++) word_base[l] = $urandom_range(HIST_WORDS - words);
    repeat (cycles) begin
      for (int l = 0; l < LANES; l++) begin
        valid[l] = $urandom_range(99) < 60;
        lane_bin[l] = (word_base[l] + $urandom_range(words - 1)) * WORD_BINS + $urandom_range(3);
      end
      drive(b, lane_bin, valid);
      if ($urandom_range(99) < 20) idle_cycles($urandom_range(6));
    end
    close_buffer(b);
    drain();
  endtask

  // One column of random events, its first and last events on the first words of each lane
  task automatic column(int b, int cycles, int load_pct, int tail);
    int lane_bin[LANES];
    bit valid[LANES];
    open_buffer(b);
    for (int k = 0; k < cycles; k++) begin
      for (int l = 0; l < LANES; l++) begin
        valid[l] = $urandom_range(99) < load_pct;
        if (k < tail || k >= cycles - tail) lane_bin[l] = $urandom_range(2 * WORD_BINS - 1);
        else if ($urandom_range(3) == 0) lane_bin[l] = $urandom_range(LANE_BINS - 1);
        else lane_bin[l] = $urandom_range(LANE_CHANNELS - 1) * BINS + 200 + $urandom_range(8);
      end
      if (k < tail || k >= cycles - tail) begin
        for (int l = 0; l < LANES; l++) valid[l] = 1'b1;
      end
      drive(b, lane_bin, valid);
    end
    close_buffer(b);
  endtask

  // Saturation: exactly 1,023 events leave no flag, one more sets it
  task automatic saturation(int b);
    int lane_bin[LANES];
    bit valid[LANES];
    open_buffer(b);
    for (int k = 0; k < 1100; k++) begin
      valid[0] = k < int'(MAX_COUNT);
      lane_bin[0] = 0 * BINS + 500;
      valid[1] = 1'b1;
      lane_bin[1] = 1 * BINS + 1023;
      valid[2] = 1'b1;
      lane_bin[2] = (k % 2 == 0) ? 2 * BINS + 4 : 3 * BINS + k % WORD_BINS;
      valid[3] = 1'b1;
      lane_bin[3] = k % WORD_BINS;
      drive(b, lane_bin, valid);
    end
    for (int k = 0; k < 4 * 1100; k++) begin
      for (int l = 0; l < LANES; l++) begin
        valid[l] = l == 3;
        lane_bin[l] = 3 * BINS + k % WORD_BINS;
      end
      drive(b, lane_bin, valid);
    end
    close_buffer(b);
    drain();

    // The next column on the buffer starts with its flags clear
    open_buffer(b);
    @(negedge clk);
    accum_start = 1'b0;
    @(negedge clk);
    if (sat[b] !== '0) begin
      errors++;
      $display("cycle %0d: buffer %0d flags %h after accum_start", cycle, b, sat[b]);
    end
    close_buffer(b);
    drain();
  endtask

  // Columns back to back on alternating buffers
  task automatic columns(int count, int min_cycles, int max_cycles, int load_pct);
    int b;
    b = 0;
    for (int k = 0; k < count; k++) begin
      column(b, $urandom_range(max_cycles, min_cycles), load_pct, 6);
      b = 1 - b;
    end
    drain();
  endtask

  // Abort a pass halfway, then clear and check both buffers are clean
  task automatic abort_pass();
    int lane_bin[LANES];
    bit valid[LANES];
    open_buffer(0);
    for (int k = 0; k < 500; k++) begin
      for (int l = 0; l < LANES; l++) begin
        valid[l] = 1'b1;
        lane_bin[l] = $urandom_range(LANE_BINS - 1);
      end
      drive(0, lane_bin, valid);
    end
    close_buffer(0);
    while (!pass_running) @(negedge clk);
    repeat (700) @(negedge clk);
    pass_abort   = 1'b1;
    pass_running = 1'b0;
    for (int l = 0; l < LANES; l++) expect_q[l].delete();
    @(negedge clk);
    pass_abort = 1'b0;
    if (|word_valid) begin
      errors++;
      $display("cycle %0d: words offered after the abort", cycle);
    end
    repeat (3) @(negedge clk);
    run_clear();
    pass_buffer_now(0);
    pass_buffer_now(1);
  endtask

  // Clear with the increments of a stopped column still in flight
  task automatic clear_in_flight();
    int lane_bin[LANES];
    bit valid[LANES];
    open_buffer(0);
    for (int k = 0; k < 40; k++) begin
      for (int l = 0; l < LANES; l++) begin
        valid[l] = 1'b1;
        lane_bin[l] = k % (3 * WORD_BINS);
      end
      drive(0, lane_bin, valid);
    end
    run_clear();
    pass_buffer_now(0);
    pass_buffer_now(1);
  endtask

  // Reset in mid-column and mid-pass
  task automatic reset_mid_traffic();
    int lane_bin[LANES];
    bit valid[LANES];
    open_buffer(1);
    for (int k = 0; k < 300; k++) begin
      for (int l = 0; l < LANES; l++) begin
        valid[l] = 1'b1;
        lane_bin[l] = $urandom_range(LANE_BINS - 1);
      end
      drive(1, lane_bin, valid);
    end
    close_buffer(1);
    open_buffer(0);
    for (int k = 0; k < 400; k++) begin
      for (int l = 0; l < LANES; l++) begin
        valid[l] = 1'b1;
        lane_bin[l] = $urandom_range(LANE_BINS - 1);
      end
      drive(0, lane_bin, valid);
    end
    reset_and_clear();
    pass_buffer_now(0);
    pass_buffer_now(1);
  endtask

  initial begin
    for (int l = 0; l < LANES; l++) begin
      ready_wait[l] = 0;
      took[l] = 1'b0;
    end
    for (int b = 0; b < BUFFERS; b++) begin
      last_inc_at[b] = 0;
      closed_at[b] = 0;
      drained[b] = 1'b1;
      buf_free[b] = 1'b0;
    end

    $display("tb_ty_lhr_hist: reset and clear pass");
    reset_and_clear();
    pass_buffer_now(0);
    pass_buffer_now(1);

    $display("tb_ty_lhr_hist: same bin and same word at distances 0 to 6, both buffers");
    forward_distances(0);
    forward_distances(1);

    $display("tb_ty_lhr_hist: random increments on few words");
    for (int k = 0; k < 6; k++) random_storm(k % 2, 800, 1 + k % 3);

    $display("tb_ty_lhr_hist: saturation and its flags");
    saturation(0);
    saturation(1);

    $display("tb_ty_lhr_hist: hand-over with the word stream always ready");
    ready_mode = READY_ALWAYS;
    columns(8, 1100, 1500, 70);

    $display("tb_ty_lhr_hist: hand-over under random backpressure");
    ready_mode = READY_RANDOM;
    ready_pct  = 40;
    columns(6, 200, 3000, 50);
    ready_pct = 5;
    columns(3, 100, 400, 90);

    $display("tb_ty_lhr_hist: columns of 4,160 cycles, one bin a cycle at the peak lanes");
    ready_mode  = READY_BIN_A_CYCLE;
    column_gaps = 0;
    columns(6, PASS_LIMIT, PASS_LIMIT, 60);
    if (column_gaps != 0) begin
      errors++;
      $display("%0d columns of 4,160 cycles waited for a free buffer", column_gaps);
    end
    $display("tb_ty_lhr_hist: COLUMN beat to FREE at most %0d cycles, pass at most %0d",
             worst_column, worst_pass);

    $display("tb_ty_lhr_hist: pass abort");
    ready_mode = READY_RANDOM;
    ready_pct  = 30;
    abort_pass();

    $display("tb_ty_lhr_hist: clear pass with increments in flight");
    clear_in_flight();

    $display("tb_ty_lhr_hist: reset in mid-column and mid-pass");
    reset_mid_traffic();

    drain();
    $display("tb_ty_lhr_hist: %0d increments, %0d passes, %0d words checked", increments, passes,
             words_checked);
    $display("tb_ty_lhr_hist: drain report at most %0d cycles after the last increment",
             worst_idle);
    if (errors != 0) $error("tb_ty_lhr_hist: FAIL, %0d errors", errors);
    else $display("tb_ty_lhr_hist: PASS");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #(2 * 3000000);
    $error("tb_ty_lhr_hist: FAIL, cycle watchdog");
    $finish;
  end

endmodule
