// Accumulation and finish pass testbench

module tb_ty_fps_accum;
  import ty_fps_pkg::*;

  localparam int unsigned FINISH_SLACK = 64;
  localparam int unsigned IDLE_LIMIT = 8;
  localparam longint WATCHDOG = 64'd4_000_000;

  typedef enum int {
    PATTERN_SCAN,
    PATTERN_PARTNERS,
    PATTERN_RANDOM,
    PATTERN_ONE,
    PATTERN_ROUNDING
  } pattern_e;

  typedef enum int {
    TAIL_FREE,
    TAIL_RECORDS_LAST,
    TAIL_APPENDS_LAST
  } tail_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic stop = 1'b0;
  logic mean = 1'b1;
  logic pt_valid = 1'b0;
  logic pt_ready;
  vox_point_t pt = '0;
  logic acc_idle;
  logic acc_stall;
  logic finish_start = 1'b0;
  logic [SLOT_W:0] voxels = '0;
  logic finish_done;
  logic acc_rd_en;
  logic [STORE_BANK_W-1:0] acc_rd_bank;
  logic [STORE_ROW_W-1:0] acc_rd_row;
  logic [STORE_WORD_W-1:0] acc_rdata;
  logic acc_wr_en;
  logic [STORE_BANK_W-1:0] acc_wr_bank;
  logic [STORE_ROW_W-1:0] acc_wr_row;
  logic [STORE_WORD_W-1:0] acc_wdata;
  logic app_valid;
  logic app_ready;
  append_t app;
  logic app_gate = 1'b1;
  logic store_app_valid;
  logic store_app_ready;
  int app_ready_pct = 100;
  logic rec_valid;
  logic rec_ready = 1'b1;
  rec_t rec;
  point_t start_point;
  logic wide_rd_en = 1'b0;
  logic [STORE_ROW_W-1:0] wide_rd_row = '0;
  logic [STORE_BANKS-1:0][STORE_WORD_W-1:0] wide_rdata;

  // Reference of the current job, by slot
  int unsigned ref_count[MAX_ENTRIES];
  longint ref_sum[MAX_ENTRIES][3];
  point_t ref_first[MAX_ENTRIES];
  int unsigned ref_first_index[MAX_ENTRIES];
  int unsigned ref_voxels = 0;
  vox_point_t stream_q[$];
  logic [REC_W-1:0] rec_expect_q[$];
  point_t app_expect_q[$];
  point_t rep[MAX_ENTRIES];

  longint cycle = 0;
  int errors = 0;
  int rec_ready_pct = 100;
  int reset_edges = 0;
  bit reset_last = 1'b0;
  bit refused_last = 1'b0;
  bit held_last = 1'b0;
  bit checking = 1'b0;
  int recs_taken = 0;
  int apps_taken = 0;
  int done_pulses = 0;
  longint stalls = 0;
  longint jobs = 0;
  longint points_total = 0;
  longint stalls_total = 0;
  string test_name = "all";
  tail_e tail_mode = TAIL_FREE;

  always #5 clk = ~clk;

  ty_fps_accum u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_stop        (stop),
      .i_mean        (mean),
      .i_pt_valid    (pt_valid),
      .o_pt_ready    (pt_ready),
      .i_pt          (pt),
      .o_idle        (acc_idle),
      .o_stall       (acc_stall),
      .i_finish_start(finish_start),
      .i_voxels      (voxels),
      .o_finish_done (finish_done),
      .o_rd_en       (acc_rd_en),
      .o_rd_bank     (acc_rd_bank),
      .o_rd_row      (acc_rd_row),
      .i_rdata       (acc_rdata),
      .o_wr_en       (acc_wr_en),
      .o_wr_bank     (acc_wr_bank),
      .o_wr_row      (acc_wr_row),
      .o_wdata       (acc_wdata),
      .o_app_valid   (app_valid),
      .i_app_ready   (app_ready),
      .o_app         (app),
      .o_rec_valid   (rec_valid),
      .i_rec_ready   (rec_ready),
      .o_rec         (rec)
  );

  ty_fps_store u_store (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_stop         (stop),
      .i_capture_index('0),
      .o_start_point  (start_point),
      .i_acc_rd_en    (acc_rd_en),
      .i_acc_rd_bank  (acc_rd_bank),
      .i_acc_rd_row   (acc_rd_row),
      .o_acc_rdata    (acc_rdata),
      .i_acc_wr_en    (acc_wr_en),
      .i_acc_wr_bank  (acc_wr_bank),
      .i_acc_wr_row   (acc_wr_row),
      .i_acc_wdata    (acc_wdata),
      .i_app_valid    (store_app_valid),
      .o_app_ready    (store_app_ready),
      .i_app          (app),
      .i_wide_rd_en   (wide_rd_en),
      .i_wide_rd_row  (wide_rd_row),
      .o_wide_rdata   (wide_rdata),
      .i_wide_wr_en   ('0),
      .i_wide_wr_row  ('0),
      .i_wide_wdata   ('0)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference

  // Representative of a voxel: floor((2 S + c) / (2 c)) - 32,768 on the offset sum
  function automatic logic signed [COORD_W-1:0] mean_coord(longint sum, int unsigned count);
    longint numerator;
    longint denominator;
    longint value;
    longint signed_twice;
    longint c;
    c = count;
    numerator = 2 * sum + c;
    denominator = 2 * c;
    value = numerator / denominator - 32768;

    // Cross-check against round half up on the signed sum: 2 c v - c <= 2 T < 2 c v + c
    signed_twice = 2 * (sum - 32768 * c);
    if (!(denominator * value - c <= signed_twice && signed_twice < denominator * value + c)
        || value < -32768 || value > 32767) begin
      errors++;
      $display("FAIL reference: mean of sum %0d over %0d gives %0d", sum, count, value);
    end
    return COORD_W'(value);
  endfunction

  function automatic logic [REC_W-1:0] voxel_record(int unsigned slot);
    vox_rec_t record;
    record             = '0;
    record.point       = rep[slot];
    record.count       = ref_count[slot];
    record.first_index = ref_first_index[slot];
    return REC_W'(record);
  endfunction

  function automatic void ref_clear();
    ref_voxels = 0;
    stream_q.delete();
  endfunction

  // Add one point of slot to the stream and the reference
  function automatic void ref_point(int unsigned slot, point_t point);
    vox_point_t item;
    item = '0;
    item.slot = SLOT_W'(slot);
    item.point = point;
    item.index = INDEX_W'(stream_q.size());
    if (slot == ref_voxels) begin
      item.first = 1'b1;
      ref_voxels++;
      ref_count[slot] = 0;
      for (int axis = 0; axis < 3; axis++) ref_sum[slot][axis] = 0;
      ref_first[slot] = point;
      ref_first_index[slot] = stream_q.size();
    end
    ref_count[slot]++;
    ref_sum[slot][0] += longint'(point.x) + 32768;
    ref_sum[slot][1] += longint'(point.y) + 32768;
    ref_sum[slot][2] += longint'(point.z) + 32768;
    stream_q.push_back(item);
  endfunction

  function automatic point_t random_point(int span);
    point_t point;
    if (span >= 65536) begin
      point.x = COORD_W'($urandom());
      point.y = COORD_W'($urandom());
      point.z = COORD_W'($urandom());
    end else begin
      point.x = COORD_W'($urandom_range(span - 1) - span / 2);
      point.y = COORD_W'($urandom_range(span - 1) - span / 2);
      point.z = COORD_W'($urandom_range(span - 1) - span / 2);
    end
    return point;
  endfunction

  function automatic point_t int16_extreme();
    point_t point;
    logic signed [COORD_W-1:0] corners[4] = '{16'sh8000, 16'sh8001, 16'sh7FFE, 16'sh7FFF};
    point.x = corners[$urandom_range(3)];
    point.y = corners[$urandom_range(3)];
    point.z = corners[$urandom_range(3)];
    return point;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Streams

  // Runs of one voxel as a scan makes them, with an occasional return to a recent voxel
  function automatic void make_scan(int points, int max_run);
    while (stream_q.size() < points) begin
      int unsigned slot;
      int run;
      if (ref_voxels == 0 || ($urandom_range(99) < 85 && ref_voxels < MAX_ENTRIES)) begin
        slot = ref_voxels;
      end else begin
        int back;
        back = $urandom_range((ref_voxels < 8) ? ref_voxels - 1 : 7);
        slot = ref_voxels - 1 - back;
      end
      run = $urandom_range(max_run, 1);
      for (int p = 0; p < run && stream_q.size() < points; p++) begin
        ref_point(slot, random_point(($urandom_range(9) == 0) ? 65536 : 2048));
      end
    end
  endfunction

  // Slots s and s xor 32 share a store row; interleave them, open or not
  function automatic void make_partners(int points, int voxel_limit);
    int unsigned last_slot = 0;
    while (stream_q.size() < points) begin
      int unsigned slot;
      int unsigned partner;
      int draw;
      draw = $urandom_range(99);
      partner = last_slot ^ 32;
      if (ref_voxels == 0 || (draw < 15 && ref_voxels < voxel_limit)) slot = ref_voxels;
      else if (draw < 60 && partner < ref_voxels) slot = partner;
      else if (draw < 80) slot = last_slot;
      else slot = $urandom_range(ref_voxels - 1);
      ref_point(slot, random_point(65536));
      last_slot = slot;
    end
  endfunction

  // Any open slot, so points of one bank and different rows follow each other
  function automatic void make_random(int points, int voxel_limit, int new_pct, int bank_pct);
    int unsigned last_slot = 0;
    while (stream_q.size() < points) begin
      int unsigned slot;
      if (ref_voxels == 0 || ($urandom_range(99) < new_pct && ref_voxels < voxel_limit)) begin
        slot = ref_voxels;
      end else if ($urandom_range(99) < bank_pct && ref_voxels > 64) begin
        // Another row of the last slot's bank
        int unsigned rows;
        rows = (ref_voxels - 1 - last_slot % 32) / 32;
        slot = last_slot % 32 + 32 * $urandom_range(rows);
      end else begin
        slot = $urandom_range(ref_voxels - 1);
      end
      ref_point(slot, random_point(65536));
      last_slot = slot;
    end
  endfunction

  // Voxels whose means fall on exact halves, with negative and int16 extreme coordinates
  function automatic void make_rounding(int voxel_count);
    for (int v = 0; v < voxel_count; v++) begin
      int unsigned slot;
      int size;
      point_t base;
      slot = ref_voxels;
      size = $urandom_range(6, 1);
      case ($urandom_range(3))
        0: base = int16_extreme();
        1: base = random_point(16);
        default: base = random_point(65536);
      endcase
      for (int p = 0; p < size; p++) begin
        point_t point;
        point = base;
        // Alternate by one around the base, so even sizes land on halves
        if (p % 2 == 1) begin
          point.x = (base.x == 16'sh7FFF) ? base.x - 1 : base.x + 1;
          point.y = (base.y == 16'sh8000) ? base.y + 1 : base.y - 1;
          point.z = (base.z == 16'sh7FFF) ? base.z - 1 : base.z + 1;
        end
        if ($urandom_range(9) == 0) point = int16_extreme();
        ref_point(slot, point);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scoreboard

  always @(posedge clk) begin
    cycle <= cycle + 1;
    refused_last <= rst_n && !stop && pt_valid && !pt_ready;
    held_last <= rst_n && !stop && !pt_ready;
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    reset_last <= !rst_n && reset_edges > 0;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog: %0d cycles", cycle);
      $finish;
    end

    // Nothing moves in reset. Point ready comes from flops and may be high, but a point taken in
    // reset must be dropped, so the pipeline is empty when reset ends.
    if (!rst_n && reset_edges > 0
        && (rec_valid || app_valid || acc_rd_en || acc_wr_en || finish_done)) begin
      errors++;
      $display("FAIL cycle %0d: output high in reset", cycle);
    end
    if (rst_n && reset_last && !acc_idle) begin
      errors++;
      $display("FAIL cycle %0d: a point taken in reset is still in the pipeline", cycle);
    end

    if (rst_n && !stop) begin
      // A point waits only in a cycle counted as a stall, which is reported a cycle later
      if ((refused_last && !acc_stall) || (acc_stall && !held_last)) begin
        errors++;
        $display("FAIL cycle %0d: stall %b after a cycle with ready %b", cycle, acc_stall,
                 !held_last);
      end
      if (acc_stall) stalls++;

      if (rec_valid && rec_ready) begin
        recs_taken++;
        if (!checking || rec_expect_q.size() == 0) begin
          errors++;
          $display("FAIL cycle %0d: record with none expected", cycle);
        end else begin
          logic [REC_W-1:0] expected;
          int unsigned slot;
          expected = rec_expect_q.pop_front();
          slot = ref_voxels - 1 - rec_expect_q.size();
          if (rec.data !== expected || rec.last !== (rec_expect_q.size() == 0)) begin
            errors++;
            if (errors < 20) begin
              $display("FAIL cycle %0d: record %0d got %h last %b, expected %h last %b", cycle,
                       slot, rec.data, rec.last, expected, rec_expect_q.size() == 0);
            end
          end
        end
      end

      if (app_valid && app_ready) begin
        apps_taken++;
        if (!checking || app_expect_q.size() == 0) begin
          errors++;
          $display("FAIL cycle %0d: append with none expected", cycle);
        end else begin
          point_t expected;
          expected = app_expect_q.pop_front();
          if (app.valid !== 2'b01 || app.point[0] !== expected
              || app.last !== (app_expect_q.size() == 0)) begin
            errors++;
            if (errors < 20) begin
              $display("FAIL cycle %0d: append %0d got %h valid %b last %b, expected %h", cycle,
                       ref_voxels - 1 - app_expect_q.size(), app.point[0], app.valid, app.last,
                       expected);
            end
          end
        end
      end

      if (finish_done) begin
        done_pulses++;
        if (rec_expect_q.size() != 0 || app_expect_q.size() != 0) begin
          errors++;
          $display("FAIL cycle %0d: finish done with %0d records and %0d appends left", cycle,
                   rec_expect_q.size(), app_expect_q.size());
        end
      end
    end
  end

  // Draw the record ready; at a pass's end one stream can be made to finish after the other
  always @(negedge clk) begin
    rec_ready = $urandom_range(99) < rec_ready_pct;
    if (tail_mode == TAIL_RECORDS_LAST && rec_expect_q.size() <= 3 && app_expect_q.size() != 0) begin
      rec_ready = 1'b0;
    end
  end

  // The store writes a row when its upper entry is appended; no accumulation read may follow
  bit row_appended[STORE_BANKS][STORE_ROWS];
  int unsigned app_index = 0;

  always @(posedge clk) begin
    if (!rst_n || stop || finish_start) begin
      app_index = 0;
      foreach (row_appended[b, r]) row_appended[b][r] = 1'b0;
    end else begin
      if (checking && acc_rd_en && row_appended[acc_rd_bank][acc_rd_row]) begin
        errors++;
        $display("FAIL cycle %0d: bank %0d row %0d read after an append rewrote it", cycle,
                 acc_rd_bank, acc_rd_row);
      end
      if (app_valid && app_ready) begin
        if (app_index[5]) row_appended[app_index%STORE_BANKS][app_index/(2*STORE_BANKS)] = 1'b1;
        app_index++;
      end
    end
  end

  // Hold appends back at random on top of the store's own waits
  always @(negedge clk) begin
    app_gate = $urandom_range(99) < app_ready_pct;
    if (tail_mode == TAIL_APPENDS_LAST && app_expect_q.size() <= 3 && rec_expect_q.size() != 0) begin
      app_gate = 1'b0;
    end
  end

  assign store_app_valid = app_valid && app_gate;
  assign app_ready = store_app_ready && app_gate;

  // ---------------------------------------------------------------------------------------------
  // Jobs

  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    finish_start = 1'b0;
    stop = 1'b0;
    offer_in_reset(3);
    rst_n = 1'b1;
  endtask

  // Offer random points while reset holds, none of which may be kept
  task automatic offer_in_reset(int cycles);
    repeat (cycles) begin
      pt_valid = $urandom_range(1);
      pt.slot  = SLOT_W'($urandom());
      pt.first = $urandom_range(1);
      pt.point = random_point(65536);
      pt.index = INDEX_W'($urandom());
      pt.last  = $urandom_range(1);
      @(negedge clk);
    end
    pt_valid = 1'b0;
  endtask

  // Drive the stream with gaps of gap_pct; stop_at >= 0 ends it with a stop after that many points
  task automatic drive_stream(int gap_pct, int stop_at, output longint cycles);
    longint began;
    int sent;
    bit taken;
    stalls = 0;
    taken = 1'b1;
    sent = 0;
    began = cycle;
    while (sent < stream_q.size()) begin
      if (stop_at >= 0 && sent >= stop_at) break;
      // Leave a gap only between points, never under a waiting one
      if (taken && $urandom_range(99) < gap_pct) begin
        pt_valid = 1'b0;
        @(negedge clk);
        continue;
      end
      // Ready depends on flops only, so it can be read ahead of the edge
      pt_valid = 1'b1;
      pt = stream_q[sent];
      #1;
      taken = pt_ready;
      @(negedge clk);
      if (taken) sent++;
    end
    pt_valid = 1'b0;

    // Count the cycles that the last point still loses in A
    #1;
    while (stop_at < 0 && rst_n && !pt_ready) begin
      @(negedge clk);
      #1;
    end
    cycles = cycle - began;
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (!acc_idle) begin
      @(negedge clk);
      waited++;
      if (waited > IDLE_LIMIT) begin
        errors++;
        $display("FAIL cycle %0d: not idle %0d cycles after the last point", cycle, waited);
        return;
      end
    end
  endtask

  task automatic stop_pulse(int length);
    stop = 1'b1;
    repeat (length) @(negedge clk);
    stop = 1'b0;
  endtask

  // Finish the reference's voxels and check every record, append and store entry
  task automatic run_finish(string label, int stop_after, output longint cycles);
    longint began;
    for (int v = 0; v < ref_voxels; v++) begin
      if (mean) begin
        rep[v].x = mean_coord(ref_sum[v][0], ref_count[v]);
        rep[v].y = mean_coord(ref_sum[v][1], ref_count[v]);
        rep[v].z = mean_coord(ref_sum[v][2], ref_count[v]);
      end else begin
        rep[v] = ref_first[v];
      end
      rec_expect_q.push_back(voxel_record(v));
      app_expect_q.push_back(rep[v]);
    end
    checking = 1'b1;
    done_pulses = 0;
    recs_taken = 0;
    apps_taken = 0;
    finish_start = 1'b1;
    voxels = (SLOT_W + 1)'(ref_voxels);
    began = cycle;
    @(negedge clk);
    finish_start = 1'b0;
    if (stop_after >= 0) begin
      repeat (stop_after) @(negedge clk);
      stop_pulse(1 + $urandom_range(2));
      rec_expect_q.delete();
      app_expect_q.delete();
      checking = 1'b0;
      cycles = cycle - began;
      return;
    end
    while (done_pulses == 0 && cycle - began < 4 * MAX_ENTRIES + 1000) @(negedge clk);
    cycles = cycle - began;
    if (done_pulses == 0) begin
      errors++;
      $display("FAIL %s: no finish done after %0d cycles, %0d records and %0d appends taken",
               label, cycles, recs_taken, apps_taken);
    end
    repeat (4) @(negedge clk);
    if (done_pulses > 1) begin
      errors++;
      $display("FAIL %s: %0d finish done pulses", label, done_pulses);
    end
    checking = 1'b0;
    rec_expect_q.delete();
    app_expect_q.delete();
    check_store(label);
  endtask

  // Read the store back through the wide port: every voxel is a sampling entry
  task automatic check_store(string label);
    int bad;
    bad = 0;
    for (int row = 0; row * 2 * STORE_BANKS < ref_voxels; row++) begin
      wide_rd_en  = 1'b1;
      wide_rd_row = STORE_ROW_W'(row);
      @(negedge clk);
      wide_rd_en = 1'b0;
      for (int b = 0; b < STORE_BANKS; b++) begin
        for (int half = 0; half < 2; half++) begin
          int unsigned slot;
          fps_entry_t entry;
          slot  = row * 2 * STORE_BANKS + half * STORE_BANKS + b;
          entry = fps_entry_t'(wide_rdata[b][half*ENTRY_W+:ENTRY_W]);
          if (slot < ref_voxels
              && (entry.point !== rep[slot] || entry.distance !== DIST_MAX || entry.taken !== 1'b0)) begin
            bad++;
            if (bad < 5) begin
              $display("FAIL %s: store entry %0d holds %h, expected point %h", label, slot,
                       fps_entry_t'(entry), rep[slot]);
            end
          end
        end
      end
    end
    if (bad != 0) begin
      errors++;
      $display("FAIL %s: %0d store entries wrong", label, bad);
    end
  endtask

  // One voxel pass and its finish, with the figures printed
  task automatic run_job(string label, bit mean_mode, int gap_pct, int rec_pct, int app_pct,
                         bit expect_no_stall);
    longint pass_cycles;
    longint finish_cycles;
    int errors_before;
    errors_before = errors;
    mean = mean_mode;
    rec_ready_pct = rec_pct;
    app_ready_pct = app_pct;
    drive_stream(gap_pct, -1, pass_cycles);
    wait_idle();
    if (gap_pct == 0 && pass_cycles != longint'(stream_q.size()) + stalls) begin
      errors++;
      $display("FAIL %s: %0d points took %0d cycles with %0d stalls", label, stream_q.size(),
               pass_cycles, stalls);
    end
    if (expect_no_stall && stalls != 0) begin
      errors++;
      $display("FAIL %s: %0d stall cycles on a stream with no bank meets", label, stalls);
    end
    run_finish(label, -1, finish_cycles);
    if (rec_pct == 100 && app_pct == 100 && finish_cycles > ref_voxels + FINISH_SLACK) begin
      errors++;
      $display("FAIL %s: finish took %0d cycles for %0d voxels", label, finish_cycles, ref_voxels);
    end
    jobs++;
    points_total += stream_q.size();
    stalls_total += stalls;
    $display("%s: %s, %0d points, %0d voxels, pass %0d cycles with %0d stalls (%.3f points a cycle), finish %0d cycles (V + %0d), %s",
             label, mean_mode ? "MEAN" : "FIRST", stream_q.size(), ref_voxels, pass_cycles, stalls,
             real'(stream_q.size()) / real'(pass_cycles), finish_cycles, finish_cycles - ref_voxels,
             errors == errors_before ? "ok" : "FAILED");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests

  task automatic test_scan();
    ref_clear();
    make_scan(6000, 12);
    run_job("scan", 1'b1, 0, 100, 100, 1'b1);
    ref_clear();
    make_scan(3000, 6);
    run_job("scan first", 1'b0, 0, 100, 100, 1'b1);
    ref_clear();
    make_scan(4000, 8);
    run_job("scan gaps backpressure", 1'b1, 20, 70, 60, 1'b1);

    // The last record, then the last append, taken after the other stream has ended
    for (int order = 0; order < 2; order++) begin
      tail_mode = (order == 0) ? TAIL_RECORDS_LAST : TAIL_APPENDS_LAST;
      ref_clear();
      make_scan(500, 4);
      run_job((order == 0) ? "records last" : "appends last", 1'b1, 0, 100, 100, 1'b1);
    end
    tail_mode = TAIL_FREE;
  endtask

  task automatic test_partners();
    ref_clear();
    make_partners(5000, 200);
    run_job("partners", 1'b1, 0, 100, 100, 1'b0);
    ref_clear();
    make_partners(3000, 130);
    run_job("partners first backpressure", 1'b0, 10, 50, 50, 1'b0);
  endtask

  task automatic test_random();
    ref_clear();
    make_random(6000, 3000, 30, 40);
    run_job("random", 1'b1, 0, 100, 100, 1'b0);
    ref_clear();
    make_random(4000, 2000, 30, 60);
    run_job("random first backpressure", 1'b0, 5, 40, 70, 1'b0);
    ref_clear();
    make_random(20000, MAX_ENTRIES, 90, 10);
    run_job("random full store", 1'b1, 0, 90, 90, 1'b0);
  endtask

  task automatic test_rounding();
    ref_clear();
    make_rounding(1500);
    run_job("rounding", 1'b1, 0, 100, 100, 1'b1);
    ref_clear();
    make_rounding(800);
    run_job("rounding backpressure", 1'b1, 10, 30, 30, 1'b1);
    ref_clear();
    make_rounding(300);
    run_job("extremes first", 1'b0, 0, 100, 100, 1'b1);
  endtask

  // Runs of a fixed length over new slots, over row pairs, and back to a bank read before
  task automatic test_runs();
    int lengths[4] = '{1, 2, 8, 40};
    foreach (lengths[i]) begin
      ref_clear();
      while (stream_q.size() < 4000) begin
        int unsigned slot;
        slot = ref_voxels;
        for (int p = 0; p < lengths[i] && stream_q.size() < 4000; p++) begin
          ref_point(slot, random_point(65536));
        end
      end
      run_job($sformatf("runs of %0d", lengths[i]), 1'b1, 0, 100, 100, 1'b1);

      // Slots s and s xor 32 take turns within each run
      ref_clear();
      for (int pair = 0; stream_q.size() < 4000; pair++) begin
        int unsigned low;
        low = 64 * (pair / 32) + pair % 32;
        if (ref_voxels <= low) begin
          while (ref_voxels < low) ref_point(ref_voxels, random_point(65536));
        end
        ref_point(low, random_point(65536));
        ref_point(low + 32, random_point(65536));
        for (int p = 2; p < lengths[i] && stream_q.size() < 4000; p++) begin
          ref_point((p % 2 == 0) ? low : low + 32, random_point(65536));
        end
      end
      run_job($sformatf("row pairs in runs of %0d", lengths[i]), 1'b1, 0, 100, 100, 1'b0);
    end

    // Runs of three alternate between two rows of one bank, so each run's first read meets the
    // writes of the run before
    ref_clear();
    while (ref_voxels < 200) ref_point(ref_voxels, random_point(65536));
    for (int r = 0; stream_q.size() < 4000; r++) begin
      int unsigned slot;
      slot = 64 * (r % 2) + (r / 2) % 64;
      for (int p = 0; p < 3; p++) ref_point(slot, random_point(65536));
    end
    run_job("runs on two rows of one bank", 1'b1, 0, 100, 100, 1'b0);
  endtask

  // All points in one voxel at the largest offset, so the sums reach their top bits
  task automatic test_one(int points);
    point_t top;
    top.x = 16'sh7FFF;
    top.y = 16'sh7FFF;
    top.z = 16'sh7FFF;
    ref_clear();
    for (int p = 0; p < points; p++) begin
      ref_point(0, (p % 7 == 3) ? random_point(65536) : top);
    end
    run_job("one voxel", 1'b1, 0, 100, 100, 1'b1);
  endtask

  // Stops in mid pass and mid finish; each next job must not see the stopped one
  task automatic test_stop();
    longint cycles;
    mean = 1'b1;
    ref_clear();
    make_random(2000, 600, 30, 30);
    drive_stream(0, 700 + $urandom_range(300), cycles);
    stop_pulse(1 + $urandom_range(2));
    ref_clear();
    make_scan(2000, 5);
    run_job("after stop in pass", 1'b1, 0, 100, 100, 1'b0);

    ref_clear();
    make_partners(1500, 300);
    drive_stream(0, -1, cycles);
    wait_idle();
    run_finish("stop in finish", 40 + $urandom_range(100), cycles);
    ref_clear();
    make_random(1500, 700, 30, 30);
    run_job("after stop in finish", 1'b1, 0, 60, 60, 1'b0);
  endtask

  // Resets in mid pass and mid finish, each with a point in the first cycle after reset
  task automatic test_reset();
    longint cycles;
    ref_clear();
    make_random(2000, 600, 30, 30);
    fork
      drive_stream(0, -1, cycles);
      begin
        repeat (500 + $urandom_range(300)) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    offer_in_reset(3);
    rst_n = 1'b1;
    ref_clear();
    make_scan(1500, 5);
    run_job("after reset in pass", 1'b1, 0, 100, 100, 1'b0);

    ref_clear();
    make_partners(1500, 300);
    mean = 1'b0;
    drive_stream(0, -1, cycles);
    wait_idle();
    fork
      run_finish("reset in finish", -1, cycles);
      begin
        repeat (30 + $urandom_range(60)) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    checking = 1'b0;
    rec_expect_q.delete();
    app_expect_q.delete();
    finish_start = 1'b0;
    offer_in_reset(2);
    rst_n = 1'b1;
    ref_clear();
    make_random(1500, 700, 30, 30);
    run_job("after reset in finish", 1'b0, 0, 60, 60, 1'b0);
  endtask

  initial begin
    int one_points;
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("one_points=%d", one_points)) one_points = 100000;
    $display("tb_ty_fps_accum: test %s", test_name);
    reset_block();
    repeat (2) @(negedge clk);

    if (test_name == "scan" || test_name == "all") test_scan();
    if (test_name == "partners" || test_name == "all") test_partners();
    if (test_name == "random" || test_name == "all") test_random();
    if (test_name == "rounding" || test_name == "all") test_rounding();
    if (test_name == "runs" || test_name == "all") test_runs();
    if (test_name == "one" || test_name == "all") test_one(one_points);
    if (test_name == "stop" || test_name == "all") test_stop();
    if (test_name == "reset" || test_name == "all") test_reset();

    repeat (10) @(negedge clk);
    $display("tb_ty_fps_accum: %0d jobs, %0d points, %0d stall cycles, %0d cycles", jobs,
             points_total, stalls_total, cycle);
    if (jobs == 0) begin
      errors++;
      $display("FAIL no job ran for test %s", test_name);
    end
    if (errors == 0) $display("tb_ty_fps_accum: PASS");
    else $display("tb_ty_fps_accum: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
