// Ingest and histogram testbench

module tb_ty_lhr_ingest;
  import ty_lhr_pkg::*;

  localparam int unsigned BUF_W = $clog2(BUFFERS);
  localparam int unsigned LANE_BINS = LANE_CHANNELS * BINS;
  localparam int unsigned MAX_COUNT = 1023;
  localparam int unsigned MAX_TOTAL = (1 << TOTAL_W) - 1;
  localparam int unsigned MAX_SHOTS = (1 << SHOT_W) - 1;
  localparam int unsigned MAX_DROPS = (1 << DROP_W) - 1;

  // Limits of the interface specification
  localparam int unsigned CLEAR_LIMIT = 1100;
  localparam int unsigned NO_DROP_PERIOD = 4160;

  typedef enum int {
    COL_NONE,
    COL_ACCUM,
    COL_DROP
  } col_state_e;

  // Reference column: metadata and histogram
  typedef struct {
    int unsigned number;
    int unsigned azimuth;
    int unsigned shots;
    int unsigned dropped;
    bit [CHANNELS-1:0] saturated;
    int unsigned total[CHANNELS];
    int unsigned count[LANES][LANE_BINS];
  } column_t;

  logic                                         clk = 1'b0;
  logic                                         rst_n = 1'b0;
  logic                                         evt_valid = 1'b0;
  logic                                         evt_ready;
  logic      [            1:0]                  evt_kind = '0;
  logic      [ EVT_DATA_W-1:0]                  evt_data = '0;
  logic      [   CHANNELS-1:0]                  chan_enable = '1;
  logic      [      TDC_W-1:0]                  gate_start = '0;
  logic      [BIN_SHIFT_W-1:0]                  bin_shift = '0;
  logic                                         enable = 1'b0;
  logic                                         start = 1'b0;
  logic                                         stop = 1'b0;
  logic                                         halted = 1'b0;

  logic      [      LANES-1:0]                  inc_valid;
  logic      [      BUF_W-1:0]                  inc_buf;
  logic      [      LANES-1:0][ LANE_BIN_W-1:0] inc_bin;
  logic                                         accum_start;
  logic      [      BUF_W-1:0]                  accum_buf;
  logic      [    BUFFERS-1:0]                  accum_idle;
  logic      [    BUFFERS-1:0][   CHANNELS-1:0] sat;
  logic                                         clear_start;
  logic                                         hist_clearing;
  logic                                         pass_start;
  logic      [      BUF_W-1:0]                  pass_buf;
  logic                                         pass_abort;
  logic                                         pass_done;
  logic                                         meta_valid;
  logic                                         meta_ready = 1'b1;
  col_meta_t                                    meta;
  cnt_evt_t                                     cnt;
  logic                                         clearing;
  logic                                         busy;
  logic      [      LANES-1:0]                  word_valid;
  logic      [      LANES-1:0]                  word_ready = '0;
  logic      [      LANES-1:0][HIST_WORD_W-1:0] word;

  ty_lhr_ingest u_ingest (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_evt_valid  (evt_valid),
      .o_evt_ready  (evt_ready),
      .i_evt_kind   (evt_kind),
      .i_evt_data   (evt_data),
      .i_chan_enable(chan_enable),
      .i_gate_start (gate_start),
      .i_bin_shift  (bin_shift),
      .i_enable     (enable),
      .i_start      (start),
      .i_stop       (stop),
      .i_halted     (halted),
      .o_inc_valid  (inc_valid),
      .o_inc_buf    (inc_buf),
      .o_inc_bin    (inc_bin),
      .o_accum_start(accum_start),
      .o_accum_buf  (accum_buf),
      .i_accum_idle (accum_idle),
      .i_sat        (sat),
      .o_clear_start(clear_start),
      .i_clearing   (hist_clearing),
      .o_pass_start (pass_start),
      .o_pass_buf   (pass_buf),
      .o_pass_abort (pass_abort),
      .i_pass_done  (pass_done),
      .o_meta_valid (meta_valid),
      .i_meta_ready (meta_ready),
      .o_meta       (meta),
      .o_cnt        (cnt),
      .o_clearing   (clearing),
      .o_busy       (busy)
  );

  ty_lhr_hist u_hist (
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
      .o_clearing   (hist_clearing),
      .i_pass_start (pass_start),
      .i_pass_buf   (pass_buf),
      .i_pass_abort (pass_abort),
      .o_pass_done  (pass_done),
      .o_word_valid (word_valid),
      .i_word_ready (word_ready),
      .o_word       (word)
  );

  // Reference state, judged beat by beat in port order
  col_state_e                        ref_col = COL_NONE;
  column_t                           ref_open;
  column_t                           ref_full_q                [       $];
  bit                                ref_proc = 1'b0;
  int unsigned                       ref_number = 0;
  int unsigned                       ref_drop_run = 0;
  longint unsigned                   ref_cnt                   [COUNTERS];
  longint unsigned                   dut_cnt                   [COUNTERS];
  logic            [HIST_WORD_W-1:0] expect_q                  [   LANES] [$];

  // Stimulus knobs
  int                                slot_pct = 70;
  int                                hot_pct = 0;
  int                                hot_code = 0;
  int                                ready_mode = 0;
  int                                meta_pct = 100;
  int                                ready_wait                [   LANES];
  bit                                took                      [   LANES];

  longint                            cycle = 0;
  int                                errors = 0;
  int                                columns_checked = 0;
  longint                            words_checked = 0;
  longint                            last_column_at = 0;
  int                                drops_in_long_columns = 0;
  bit                                long_columns = 1'b0;
  int                                reset_edges = 0;
  bit                                start_q = 1'b0;
  bit                                stop_q = 1'b0;

  always #1 clk = ~clk;

  function automatic int unsigned ones(bit [CHANNELS-1:0] mask);
    int unsigned n;
    n = 0;
    for (int c = 0; c < CHANNELS; c++) n += mask[c];
    return n;
  endfunction

  function automatic void clear_column(ref column_t column);
    column.shots = 0;
    column.azimuth = 0;
    column.saturated = '0;
    for (int c = 0; c < CHANNELS; c++) column.total[c] = 0;
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < LANE_BINS; b++) column.count[l][b] = 0;
    end
  endfunction

  // Gate and bin of a slot's code
  function automatic bit in_gate(int code, output int bin);
    int diff;
    diff = code - int'(gate_start);
    bin  = diff >>> bin_shift;
    return diff >= 0 && bin <= int'(BINS - 1);
  endfunction

  // Open a column: accumulate when a buffer is FREE, else drop it
  function automatic void ref_open_column();
    int unsigned busy_buffers;
    busy_buffers = ref_full_q.size() + (ref_proc ? 1 : 0);
    if (busy_buffers < BUFFERS) begin
      ref_col = COL_ACCUM;
      clear_column(ref_open);
      ref_open.number  = ref_number;
      ref_open.dropped = ref_drop_run;
      ref_drop_run     = 0;
    end else begin
      ref_col = COL_DROP;
      ref_cnt[CNT_DROPPED]++;
      if (ref_drop_run < MAX_DROPS) ref_drop_run++;
      if (long_columns) begin
        drops_in_long_columns++;
        errors++;
        $display("cycle %0d: column %0d dropped after a column of at least %0d cycles", cycle,
                 ref_number, NO_DROP_PERIOD);
      end
    end
    ref_number = (ref_number + 1) % (1 << COLUMN_NUM_W);
  endfunction

  // Judge the beat on the port by the state of its cycle
  function automatic void ref_beat(logic [1:0] kind, logic [EVT_DATA_W-1:0] data, bit running);
    bit accumulating;
    accumulating = running && ref_col == COL_ACCUM;
    case (kind)
      EVT_EVENTS: begin
        for (int l = 0; l < LANES; l++) begin
          evt_slot_t slot;
          int bin;
          int channel;
          slot = evt_slot_t'(data[l*SLOT_W+:SLOT_W]);
          channel = l * LANE_CHANNELS + int'(slot.channel);
          if (!slot.valid) continue;
          if (!accumulating) begin
            ref_cnt[CNT_EVT_LOST]++;
          end else if (!chan_enable[channel] || !in_gate(int'(slot.code), bin)) begin
            ref_cnt[CNT_EVT_GATED]++;
          end else begin
            int lane_bin;
            ref_cnt[CNT_EVT_TAKEN]++;
            lane_bin = int'(slot.channel) * BINS + bin;
            if (ref_open.count[l][lane_bin] == MAX_COUNT) ref_open.saturated[channel] = 1'b1;
            else ref_open.count[l][lane_bin]++;
            if (ref_open.total[channel] < MAX_TOTAL) ref_open.total[channel]++;
          end
        end
      end
      EVT_SHOT: begin
        if (accumulating) begin
          ref_cnt[CNT_SHOTS]++;
          if (ref_open.shots < MAX_SHOTS) ref_open.shots++;
        end
      end
      EVT_COLUMN: begin
        if (running) begin
          if (ref_col == COL_ACCUM) begin
            ref_open.azimuth = int'(data[AZ_W-1:0]);
            ref_full_q.push_back(ref_open);
            ref_cnt[CNT_COLUMNS]++;
            ref_cnt[CNT_SAT_CHANNELS] += ones(ref_open.saturated);
          end
          ref_open_column();
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void check_meta(column_t column);
    bit bad;
    bad = meta.number != COLUMN_NUM_W'(column.number) || meta.azimuth != AZ_W'(column.azimuth)
       || meta.shots != SHOT_W'(column.shots) || meta.dropped != DROP_W'(column.dropped)
       || meta.saturated != column.saturated;
    for (int c = 0; c < CHANNELS; c++) bad = bad || meta.total[c] != TOTAL_W'(column.total[c]);
    if (bad) begin
      errors++;
      $display("cycle %0d: metadata of column %0d wrong", cycle, column.number);
      $display("  got number %0d azimuth %0d shots %0d dropped %0d saturated %h", meta.number,
               meta.azimuth, meta.shots, meta.dropped, meta.saturated);
      $display("  expected number %0d azimuth %0d shots %0d dropped %0d saturated %h",
               column.number, column.azimuth, column.shots, column.dropped, column.saturated);
      for (int c = 0; c < CHANNELS; c++) begin
        if (meta.total[c] != TOTAL_W'(column.total[c])) begin
          $display("  channel %0d total %0d expected %0d", c, meta.total[c], column.total[c]);
        end
      end
    end
    for (int l = 0; l < LANES; l++) begin
      for (int w = 0; w < HIST_WORDS; w++) begin
        logic [HIST_WORD_W-1:0] value;
        for (int j = 0; j < WORD_BINS; j++) begin
          value[j*COUNT_W+:COUNT_W] = COUNT_W'(column.count[l][w*WORD_BINS+j]);
        end
        expect_q[l].push_back(value);
      end
    end
    columns_checked++;
  endfunction

  // Run the reference on the values of each cycle, and score the words and counters
  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    start_q <= rst_n && start;
    stop_q <= rst_n && stop;
    for (int l = 0; l < LANES; l++) took[l] = rst_n && word_valid[l] && word_ready[l];
    if (!rst_n) begin
      if (evt_ready !== 1'b0) begin
        errors++;
        $display("cycle %0d: event ready high in reset", cycle);
      end
      ref_col = COL_NONE;
      ref_full_q.delete();
      ref_proc = 1'b0;
      ref_number = 0;
      ref_drop_run = 0;
      for (int l = 0; l < LANES; l++) expect_q[l].delete();
    end else begin
      if (evt_ready !== 1'b1) begin
        errors++;
        $display("cycle %0d: event ready low out of reset", cycle);
      end

      // Count the unit's counter increments
      dut_cnt[CNT_EVT_TAKEN] += cnt.evt_taken;
      dut_cnt[CNT_EVT_GATED] += cnt.evt_gated;
      dut_cnt[CNT_EVT_LOST] += cnt.evt_lost;
      dut_cnt[CNT_SHOTS] += cnt.shot;
      dut_cnt[CNT_COLUMNS] += cnt.column;
      dut_cnt[CNT_DROPPED] += cnt.dropped;
      dut_cnt[CNT_SAT_CHANNELS] += cnt.sat_channels;

      // Words of the passes in order
      for (int l = 0; l < LANES; l++) begin
        if (took[l]) begin
          if (expect_q[l].size() == 0) begin
            errors++;
            $display("cycle %0d: lane %0d word with no column", cycle, l);
          end else begin
            logic [HIST_WORD_W-1:0] expected;
            expected = expect_q[l].pop_front();
            words_checked++;
            if (word[l] !== expected) begin
              errors++;
              if (errors < 40) begin
                $display("cycle %0d: lane %0d word %0d got %h expected %h", cycle, l,
                         HIST_WORDS - 1 - expect_q[l].size(), word[l], expected);
              end
            end
          end
        end
      end

      // Passes end and start as the unit reports them. The histogram aborts a pass one cycle
      // after the stop, so the pass may still report its end in that cycle.
      if (pass_done && !stop_q) begin
        if (!ref_proc) begin
          errors++;
          $display("cycle %0d: pass_done with no column in processing", cycle);
        end
        ref_proc = 1'b0;
      end
      if (meta_valid && meta_ready) begin
        if (ref_full_q.size() == 0 || ref_proc) begin
          errors++;
          $display("cycle %0d: metadata offered with no full column waiting", cycle);
        end else begin
          check_meta(ref_full_q.pop_front());
          ref_proc = 1'b1;
        end
      end

      // The beat of this cycle, lost in the start cycle because it sees the clear pass
      if (evt_valid) begin
        ref_beat(evt_kind, evt_data, enable && !halted && !clearing && !start);
        if (evt_kind == EVT_COLUMN && enable && !halted && !clearing && !start) begin
          last_column_at = cycle;
        end
      end
      if (start_q && clearing !== 1'b1) begin
        errors++;
        $display("cycle %0d: clear pass not reported in the cycle after the start", cycle);
      end

      // Start and stop take effect at the end of their cycle
      if (start || stop) begin
        ref_col = COL_NONE;
        ref_full_q.delete();
        ref_proc = 1'b0;
        for (int l = 0; l < LANES; l++) expect_q[l].delete();
      end
      if (start) begin
        ref_number   = 0;
        ref_drop_run = 0;
      end
    end
  end

  // Drive the peak lanes' side: metadata ready and one word every four cycles, or random. The
  // lanes hold no pass in the cycle after a stop and take no word.
  always @(negedge clk) begin
    meta_ready = $urandom_range(99) < meta_pct;
    for (int l = 0; l < LANES; l++) begin
      if (stop_q) begin
        word_ready[l] = 1'b0;
      end else if (ready_mode == 0) begin
        if (took[l]) ready_wait[l] = WORD_BINS - 1;
        else if (ready_wait[l] > 0) ready_wait[l]--;
        word_ready[l] = ready_wait[l] == 0;
      end else begin
        word_ready[l] = $urandom_range(99) < 50;
      end
    end
  end

  // Beats of one cycle
  task automatic beat(logic [1:0] kind, logic [EVT_DATA_W-1:0] data);
    evt_valid = 1'b1;
    evt_kind  = kind;
    evt_data  = data;
    @(negedge clk);
    evt_valid = 1'b0;
    evt_data  = EVT_DATA_W'({$urandom, $urandom, $urandom});
    evt_kind  = 2'($urandom);
  endtask

  // Draw a code: mostly in the gate, some below it, some past its end and some on its edges
  function automatic int draw_code();
    int span;
    int pick;
    span = BINS << bin_shift;
    pick = $urandom_range(99);
    if (pick < 6 && gate_start > 0) return $urandom_range(int'(gate_start) - 1);
    if (pick < 12) return $urandom_range((1 << TDC_W) - 1, int'(gate_start) + span);
    if (pick < 14) return int'(gate_start);
    if (pick < 16) return int'(gate_start) + span - 1;
    return int'(gate_start) + $urandom_range(span - 1);
  endfunction

  task automatic events_beat();
    logic [EVT_DATA_W-1:0] data;
    for (int l = 0; l < LANES; l++) begin
      evt_slot_t slot;
      slot.valid = $urandom_range(99) < slot_pct;
      if (hot_pct != 0 && $urandom_range(99) < hot_pct) begin
        slot.channel = '0;
        slot.code = TDC_W'(hot_code);
      end else begin
        slot.channel = LANE_CH_W'($urandom);
        slot.code = TDC_W'(draw_code());
      end
      data[l*SLOT_W+:SLOT_W] = slot;
    end
    beat(EVT_EVENTS, data);
  endtask

  // A column's worth of traffic, then its COLUMN beat
  task automatic column(int cycles);
    for (int k = 0; k < cycles - 1; k++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 3) beat(EVT_SHOT, EVT_DATA_W'({$urandom, $urandom, $urandom}));
      else if (pick < 4) beat(EVT_RESERVED, EVT_DATA_W'({$urandom, $urandom, $urandom}));
      else if (pick < 12) @(negedge clk);
      else events_beat();
    end
    beat(EVT_COLUMN, EVT_DATA_W'({$urandom, $urandom, $urandom}));
  endtask

  task automatic idle(int cycles);
    evt_valid = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  // Set ENABLE with a new configuration, as the registers do
  task automatic enable_run(bit mixed_channels);
    enable = 1'b0;
    @(negedge clk);
    gate_start  = TDC_W'($urandom_range(3000));
    bin_shift   = BIN_SHIFT_W'($urandom);
    chan_enable = mixed_channels ? CHANNELS'($urandom) | CHANNELS'($urandom) : '1;
    $display("tb_ty_lhr_ingest: start, gate %0d, shift %0d, channels %h", gate_start, bin_shift,
             chan_enable);
    enable = 1'b1;
    start  = 1'b1;
    events_beat();
    start = 1'b0;
  endtask

  task automatic disable_run();
    enable = 1'b0;
    stop   = 1'b1;
    events_beat();
    stop = 1'b0;
  endtask

  // Wait for the clear pass, which must end within its limit
  task automatic wait_clear();
    longint started;
    started = cycle;
    while (clearing) events_beat();
    if (cycle - started > CLEAR_LIMIT) begin
      errors++;
      $display("cycle %0d: clear pass took %0d cycles", cycle, cycle - started);
    end
  endtask

  // Wait for every pass to finish and every word to arrive
  task automatic drain();
    int guard;
    bit pending;
    guard = 0;
    do begin
      idle(1);
      pending = busy;
      for (int l = 0; l < LANES; l++) pending = pending || expect_q[l].size() != 0;
      guard++;
    end while (pending && guard < 100000);
    idle(8);
    if (pending) begin
      errors++;
      $display("cycle %0d: passes never finished", cycle);
    end
  endtask

  task automatic check_counters(string where);
    string names[COUNTERS] = '{
        "EVT_TAKEN",
        "EVT_GATED",
        "EVT_LOST",
        "SHOTS",
        "COLUMNS",
        "DROPPED",
        "POINTS",
        "SAT_CHANNELS",
        "RING_WAIT"
    };
    for (int k = 0; k < COUNTERS; k++) begin
      if (dut_cnt[k] != ref_cnt[k]) begin
        errors++;
        $display("%s: counter %s %0d, expected %0d", where, names[k], dut_cnt[k], ref_cnt[k]);
      end
    end
    $display(
        "tb_ty_lhr_ingest: %s: taken %0d gated %0d lost %0d shots %0d columns %0d dropped %0d saturated %0d",
        where, ref_cnt[CNT_EVT_TAKEN], ref_cnt[CNT_EVT_GATED], ref_cnt[CNT_EVT_LOST],
        ref_cnt[CNT_SHOTS], ref_cnt[CNT_COLUMNS], ref_cnt[CNT_DROPPED], ref_cnt[CNT_SAT_CHANNELS]);
  endtask

  initial begin
    for (int k = 0; k < COUNTERS; k++) begin
      ref_cnt[k] = 0;
      dut_cnt[k] = 0;
    end
    for (int l = 0; l < LANES; l++) begin
      ready_wait[l] = 0;
      took[l] = 1'b0;
    end
    clear_column(ref_open);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Beats while disabled and during the clear pass after reset are lost
    $display("tb_ty_lhr_ingest: reset, clear pass, beats while disabled");
    beat(EVT_COLUMN, '0);
    wait_clear();
    column(200);
    column(50);

    $display("tb_ty_lhr_ingest: columns of 4,160 cycles never drop");
    enable_run(1'b0);
    wait_clear();
    column(300);
    long_columns = 1'b1;
    for (int k = 0; k < 5; k++) column(NO_DROP_PERIOD + $urandom_range(40));
    long_columns = 1'b0;
    drain();
    check_counters("long columns");

    $display("tb_ty_lhr_ingest: short columns drop, then a run of drops is named");
    for (int k = 0; k < 12; k++) column($urandom_range(30, 1));
    column(NO_DROP_PERIOD + 200);
    column(2000);
    column(NO_DROP_PERIOD + 200);
    for (int k = 0; k < 6; k++) column($urandom_range(400, 1));
    column(NO_DROP_PERIOD + 200);
    drain();
    check_counters("drops");

    $display("tb_ty_lhr_ingest: disabled channels, gate edges and saturation");
    disable_run();
    drain();
    enable_run(1'b1);
    wait_clear();
    column(5);
    hot_pct  = 60;
    hot_code = int'(gate_start) + 17;
    slot_pct = 100;
    column(2500);
    hot_pct  = 0;
    slot_pct = 70;
    column(NO_DROP_PERIOD + 100);
    column(3000);
    drain();
    check_counters("saturation");

    $display("tb_ty_lhr_ingest: backpressure on metadata and words");
    ready_mode = 1;
    meta_pct   = 20;
    for (int k = 0; k < 10; k++) column($urandom_range(3000, 10));
    ready_mode = 0;
    meta_pct   = 100;
    drain();
    check_counters("backpressure");

    $display("tb_ty_lhr_ingest: halt mid-column, then stop and start again");
    column(1000);
    halted = 1'b1;
    column(500);
    column(300);
    enable = 1'b0;
    stop   = 1'b1;
    events_beat();
    stop   = 1'b0;
    halted = 1'b0;
    drain();
    if (busy) begin
      errors++;
      $display("cycle %0d: busy after stop", cycle);
    end
    enable_run(1'b0);
    wait_clear();
    column(100);
    column(NO_DROP_PERIOD + 10);
    drain();
    check_counters("halt");

    $display("tb_ty_lhr_ingest: stop mid-column and mid-pass");
    column(200);
    column(900);
    disable_run();
    column(100);
    drain();
    enable_run(1'b0);
    column(20);
    wait_clear();
    column(20);
    column(NO_DROP_PERIOD);
    column(3000);
    disable_run();
    drain();
    enable_run(1'b0);
    wait_clear();
    column(10);
    column(NO_DROP_PERIOD);
    drain();
    check_counters("stop");

    $display("tb_ty_lhr_ingest: reset in mid-column, then a beat in the first cycle after it");
    column(700);
    @(negedge clk);
    rst_n  = 1'b0;
    enable = 1'b0;
    idle(3);
    rst_n = 1'b1;
    for (int k = 0; k < COUNTERS; k++) begin
      ref_cnt[k] = 0;
      dut_cnt[k] = 0;
    end
    beat(EVT_COLUMN, '0);
    wait_clear();
    enable_run(1'b0);
    wait_clear();
    column(10);
    column(NO_DROP_PERIOD);
    drain();
    check_counters("reset");

    $display("tb_ty_lhr_ingest: %0d columns and %0d words checked", columns_checked, words_checked);
    if (errors != 0) $error("tb_ty_lhr_ingest: FAIL, %0d errors", errors);
    else $display("tb_ty_lhr_ingest: PASS");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #(2 * 2000000);
    $error("tb_ty_lhr_ingest: FAIL, cycle watchdog");
    $finish;
  end

endmodule
