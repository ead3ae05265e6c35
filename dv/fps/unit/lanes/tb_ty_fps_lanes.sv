// Point store and distance lanes testbench

module tb_ty_fps_lanes;
  import ty_fps_pkg::*;
  import tb_rand_pkg::*;

  localparam longint unsigned REF_DIST_MAX = (64'd1 << DIST_W) - 1;
  localparam longint unsigned REC_DIST_MAX = (64'd1 << REC_DIST_W) - 1;
  localparam int unsigned LANE_W = $clog2(LANES);

  // Iteration limit of the specification beyond ceil(C / 32)
  localparam int unsigned SAMPLE_OVERHEAD = 16;

  // Cycles a stop may take to reach idle
  localparam int unsigned STOP_LIMIT = 2;

  localparam longint unsigned WATCHDOG = 4_000_000;

  typedef enum int {
    SCENE_RANDOM,
    SCENE_SMALL,
    SCENE_SAME,
    SCENE_CORNERS,
    SCENE_LINE
  } scene_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic stop = 1'b0;
  bit stop_before = 1'b0;

  // Store ports
  logic [SLOT_W-1:0] capture_index = '0;
  point_t start_point;
  logic acc_rd_en = 1'b0;
  logic [STORE_BANK_W-1:0] acc_rd_bank = '0;
  logic [STORE_ROW_W-1:0] acc_rd_row = '0;
  logic [STORE_WORD_W-1:0] acc_rdata;
  logic acc_wr_en = 1'b0;
  logic [STORE_BANK_W-1:0] acc_wr_bank = '0;
  logic [STORE_ROW_W-1:0] acc_wr_row = '0;
  logic [STORE_WORD_W-1:0] acc_wdata = '0;
  bit acc_manual = 1'b0;
  int spare_row = STORE_ROWS;
  logic app_valid = 1'b0;
  logic app_ready;
  append_t app = '0;
  logic wide_rd_en;
  logic [STORE_ROW_W-1:0] wide_rd_row;
  logic [STORE_BANKS-1:0][STORE_WORD_W-1:0] wide_rdata;
  logic [STORE_BANKS-1:0] wide_wr_en;
  logic [STORE_ROW_W-1:0] wide_wr_row;
  logic [STORE_BANKS-1:0][STORE_WORD_W-1:0] wide_wdata;

  // Lane ports
  logic smp_start = 1'b0;
  logic [SLOT_W:0] smp_entries = '0;
  logic [SLOT_W:0] smp_count = '0;
  logic [SLOT_W-1:0] smp_first = '0;
  logic smp_done;
  logic smp_idle;
  logic rec_valid;
  logic rec_ready = 1'b0;
  rec_t rec;

  // Reference cloud and expected records
  int ref_x[MAX_ENTRIES];
  int ref_y[MAX_ENTRIES];
  int ref_z[MAX_ENTRIES];
  longint unsigned ref_dist[MAX_ENTRIES];
  bit ref_taken[MAX_ENTRIES];
  smp_rec_t expect_q[$];
  int expect_total = 0;

  longint unsigned rng_data;
  longint unsigned rng_ready;
  longint unsigned rng_acc;
  int ready_pct = 100;
  int acc_pct = 0;

  longint unsigned cycle = 0;
  int errors = 0;
  int records_checked = 0;
  int records_this_job = 0;
  int done_pulses = 0;
  bit expect_quiet = 1'b0;
  int jobs = 0;
  longint unsigned app_stall_cycles = 0;

  always #1 clk = ~clk;

  ty_fps_store u_store (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_stop         (stop),
      .i_capture_index(capture_index),
      .o_start_point  (start_point),
      .i_acc_rd_en    (acc_rd_en),
      .i_acc_rd_bank  (acc_rd_bank),
      .i_acc_rd_row   (acc_rd_row),
      .o_acc_rdata    (acc_rdata),
      .i_acc_wr_en    (acc_wr_en),
      .i_acc_wr_bank  (acc_wr_bank),
      .i_acc_wr_row   (acc_wr_row),
      .i_acc_wdata    (acc_wdata),
      .i_app_valid    (app_valid),
      .o_app_ready    (app_ready),
      .i_app          (app),
      .i_wide_rd_en   (wide_rd_en),
      .i_wide_rd_row  (wide_rd_row),
      .o_wide_rdata   (wide_rdata),
      .i_wide_wr_en   (wide_wr_en),
      .i_wide_wr_row  (wide_wr_row),
      .i_wide_wdata   (wide_wdata)
  );

  ty_fps_lanes u_lanes (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_stop       (stop),
      .i_start      (smp_start),
      .i_entries    (smp_entries),
      .i_count      (smp_count),
      .i_first      (smp_first),
      .i_first_point(start_point),
      .o_done       (smp_done),
      .o_idle       (smp_idle),
      .o_rd_en      (wide_rd_en),
      .o_rd_row     (wide_rd_row),
      .i_rdata      (wide_rdata),
      .o_wr_en      (wide_wr_en),
      .o_wr_row     (wide_wr_row),
      .o_wdata      (wide_wdata),
      .o_rec_valid  (rec_valid),
      .i_rec_ready  (rec_ready),
      .o_rec        (rec)
  );

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("cycle %0d: FAIL %s", cycle, text);
  endfunction

  // Reference farthest-point sampling, from the interface specification
  function automatic longint unsigned square(int d);
    return longint'(d) * longint'(d);
  endfunction

  function automatic smp_rec_t make_record(int index, longint unsigned distance);
    smp_rec_t r;
    r          = '0;
    r.point.x  = 16'(ref_x[index]);
    r.point.y  = 16'(ref_y[index]);
    r.point.z  = 16'(ref_z[index]);
    r.index    = 32'(index);
    r.distance = (distance > REC_DIST_MAX) ? 32'hFFFF_FFFF : 32'(distance);
    return r;
  endfunction

  function automatic void reference(int entries, int count, int first);
    int s;
    expect_q.delete();
    for (int i = 0; i < entries; i++) begin
      ref_dist[i]  = REF_DIST_MAX;
      ref_taken[i] = 1'b0;
    end
    s = first;
    ref_taken[s] = 1'b1;
    expect_q.push_back(make_record(s, REF_DIST_MAX));
    for (int j = 1; j < count; j++) begin
      int best;
      best = -1;
      for (int i = 0; i < entries; i++) begin
        longint unsigned d;
        d = square(ref_x[i] - ref_x[s]) + square(ref_y[i] - ref_y[s]) + square(ref_z[i] - ref_z[s]);
        if (d < ref_dist[i]) ref_dist[i] = d;
        if (!ref_taken[i] && (best < 0 || ref_dist[i] > ref_dist[best])) best = i;
      end
      s = best;
      ref_taken[s] = 1'b1;
      expect_q.push_back(make_record(s, ref_dist[s]));
    end
    expect_total = count;
  endfunction

  // Fill the cloud of one scene
  function automatic int coord(scene_e scene, int i, int axis);
    case (scene)
      SCENE_SMALL: return int'(rand_range(rng_data, 0, 3)) - 1;
      SCENE_SAME: return (axis == 0) ? -1234 : (axis == 1) ? 77 : 32000;
      SCENE_CORNERS: begin
        case (rand_range(
            rng_data, 0, 5
        ))
          0: return -32768;
          1: return -32767;
          2: return 32767;
          3: return 32766;
          4: return 0;
          default: return int'(rand_range(rng_data, 0, 65535)) - 32768;
        endcase
      end
      SCENE_LINE: return (axis == 0) ? (i % 700) * 91 - 32000 : 0;
      default: return int'(rand_range(rng_data, 0, 65535)) - 32768;
    endcase
  endfunction

  function automatic void make_cloud(scene_e scene, int entries);
    for (int i = 0; i < entries; i++) begin
      ref_x[i] = coord(scene, i, 0);
      ref_y[i] = coord(scene, i, 1);
      ref_z[i] = coord(scene, i, 2);
    end
  endfunction

  // Score every record the writer takes
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !stop) begin
      if (rec_valid && rec_ready) begin
        smp_rec_t got;
        got = smp_rec_t'(rec.data);
        if (expect_q.size() == 0) begin
          fail($sformatf("record with none expected, index %0d", got.index));
        end else begin
          smp_rec_t want;
          want = expect_q.pop_front();
          if (got !== want) begin
            fail($sformatf(
                 "record %0d: got index %0d (%0d,%0d,%0d) distance %0d, expected index %0d (%0d,%0d,%0d) distance %0d",
                 records_this_job,
                 got.index,
                 got.point.x,
                 got.point.y,
                 got.point.z,
                 got.distance,
                 want.index,
                 want.point.x,
                 want.point.y,
                 want.point.z,
                 want.distance
                 ));
          end
          if (rec.last !== (expect_q.size() == 0)) begin
            fail($sformatf("record %0d: last flag %0b", records_this_job, rec.last));
          end
        end
        records_checked++;
        records_this_job++;
      end
      if (smp_done) done_pulses++;
      if (expect_quiet && (wide_rd_en || (|wide_wr_en) || rec_valid || !smp_idle)) begin
        fail("lanes busy after a stop");
      end
      if (app_valid && !app_ready) app_stall_cycles++;
      for (int b = 0; b < STORE_BANKS; b++) begin
        if (wide_wr_en[b] && 2 * LANES * int'(wide_wr_row) + b >= int'(smp_entries)) begin
          fail($sformatf("write of bank %0d row %0d, which holds no entry below C", b, wide_wr_row
               ));
        end
      end
    end
    // The lanes act on a stop at the edge, so the cycle after a stop cycle is quiet
    if (stop_before && (wide_rd_en || (|wide_wr_en) || rec_valid))
      fail("store access or record after a stop cycle");
    stop_before <= rst_n && stop;
  end

  // Writer backpressure and accumulation-port reads that meet the appends
  always @(negedge clk) begin
    rec_ready = chance(rng_ready, ready_pct);
    if (!acc_manual) begin
      acc_rd_en   = rst_n && chance(rng_acc, acc_pct);
      acc_rd_bank = STORE_BANK_W'(rand_range(rng_acc, 0, STORE_BANKS - 1));
      acc_rd_row  = STORE_ROW_W'(rand_range(rng_acc, 0, STORE_ROWS - 1));
      acc_wr_en   = rst_n && spare_row < STORE_ROWS && chance(rng_acc, acc_pct);
      acc_wr_bank = acc_rd_bank + STORE_BANK_W'(rand_range(rng_acc, 1, STORE_BANKS - 1));
      acc_wr_row  = STORE_ROW_W'(rand_range(rng_acc, spare_row, STORE_ROWS - 1));
      acc_wdata   = {STORE_WORD_W / 64{rand64(rng_acc)}};
    end
  end

  // Read every row of a loaded cloud through the accumulation port and check that entry i sits
  // in bank i mod 32, row i / 64, upper half when bit 5 is set, as a fresh entry
  task automatic check_layout(int entries);
    int rows;
    int bad;
    rows = (entries + 2 * LANES - 1) / (2 * LANES);
    bad = 0;
    acc_manual = 1'b1;
    acc_rd_en = 1'b0;
    acc_wr_en = 1'b0;
    repeat (3) @(negedge clk);
    for (int r = 0; r < rows; r++) begin
      for (int b = 0; b < STORE_BANKS; b++) begin
        acc_rd_en   = 1'b1;
        acc_rd_bank = STORE_BANK_W'(b);
        acc_rd_row  = STORE_ROW_W'(r);
        @(negedge clk);
        acc_rd_en   = 1'b0;
        acc_rd_bank = STORE_BANK_W'(b + 1);
        // The row reaches the port two cycles after its read
        @(negedge clk);
        for (int h = 0; h < 2; h++) begin
          int i;
          fps_entry_t entry;
          i = 2 * LANES * r + LANES * h + b;
          entry = fps_entry_t'(acc_rdata[h*ENTRY_W+:ENTRY_W]);
          if (i < entries && (entry.point !== {16'(ref_z[i]), 16'(ref_y[i]), 16'(ref_x[i])} ||
                              entry.distance !== DIST_W'(REF_DIST_MAX) || entry.taken !== 1'b0)) begin
            bad++;
            if (bad < 5)
              fail($sformatf("entry %0d in bank %0d row %0d half %0d: %h", i, b, r, h, entry));
          end
        end
      end
    end
    acc_manual = 1'b0;
  endtask

  // Write and read words through the accumulation port, a read and a write to different banks
  // in one cycle
  task automatic acc_port_test(int words);
    logic [STORE_WORD_W-1:0] image[int];
    int keys[$];
    int bad;
    bad = 0;
    acc_manual = 1'b1;
    acc_rd_en = 1'b0;
    acc_wr_en = 1'b0;
    @(negedge clk);
    for (int k = 0; k < words; k++) begin
      int key;
      key = int'(rand_range(rng_acc, 0, STORE_BANKS * STORE_ROWS - 1));
      acc_wr_en = 1'b1;
      acc_wr_bank = STORE_BANK_W'(key % STORE_BANKS);
      acc_wr_row = STORE_ROW_W'(key / STORE_BANKS);
      for (int w = 0; w < STORE_WORD_W / 64; w++) acc_wdata[w*64+:64] = rand64(rng_acc);
      image[key] = acc_wdata;
      keys.push_back(key);
      acc_rd_en = 1'b0;
      if (keys.size() > 1) begin
        int other;
        other = keys[rand_range(rng_acc, 0, keys.size()-2)];
        if (other % STORE_BANKS != key % STORE_BANKS) begin
          acc_rd_en   = 1'b1;
          acc_rd_bank = STORE_BANK_W'(other % STORE_BANKS);
          acc_rd_row  = STORE_ROW_W'(other / STORE_BANKS);
        end
      end
      @(negedge clk);
      acc_wr_en = 1'b0;
      if (acc_rd_en) begin
        int other;
        other = int'(acc_rd_row) * STORE_BANKS + int'(acc_rd_bank);
        acc_rd_en = 1'b0;
        acc_rd_bank = acc_rd_bank + 1'b1;
        @(negedge clk);
        if (acc_rdata !== image[other]) begin
          bad++;
          if (bad < 5)
            fail($sformatf("accumulation read of bank %0d row %0d", acc_rd_bank, acc_rd_row));
        end
      end
      acc_rd_en = 1'b0;
    end
    acc_manual = 1'b0;
    $display("accumulation port: %0d writes, %0d errors", words, bad);
  endtask

  // Append part of a cloud and stop in mid-run
  task automatic stopped_load(int entries, int taken);
    make_cloud(SCENE_RANDOM, entries);
    acc_pct = 30;
    for (int i = 0; i < taken; i++) begin
      @(negedge clk);
      app = '0;
      app.valid[0] = 1'b1;
      app.point[0] = {16'(ref_z[i]), 16'(ref_y[i]), 16'(ref_x[i])};
      app_valid = 1'b1;
      @(posedge clk);
      while (!app_ready) @(posedge clk);
    end
    @(negedge clk);
    app_valid = 1'b0;
    acc_pct = 0;
    stop = 1'b1;
    @(negedge clk);
    stop = 1'b0;
    $display("stop after %0d appends", taken);
  endtask

  // Append the cloud, one or two entries a cycle with gaps
  task automatic load(int entries);
    int i;
    i = 0;
    while (i < entries) begin
      @(negedge clk);
      if (chance(rng_data, 15)) begin
        app_valid = 1'b0;
        continue;
      end
      app = '0;
      app.valid[0] = 1'b1;
      app.point[0] = {16'(ref_z[i]), 16'(ref_y[i]), 16'(ref_x[i])};
      if (i + 1 < entries && chance(rng_data, 70)) begin
        app.valid[1] = 1'b1;
        app.point[1] = {16'(ref_z[i+1]), 16'(ref_y[i+1]), 16'(ref_x[i+1])};
      end
      app.last  = (i + int'(app.valid[1]) + 1 == entries);
      app_valid = 1'b1;
      @(posedge clk);
      while (!app_ready) @(posedge clk);
      i += int'(app.valid[1]) + 1;
    end
    @(negedge clk);
    app_valid = 1'b0;
    acc_pct   = 0;
  endtask

  task automatic start(int entries, int count, int first);
    @(negedge clk);
    smp_entries = (SLOT_W + 1)'(entries);
    smp_count   = (SLOT_W + 1)'(count);
    smp_first   = SLOT_W'(first);
    smp_start   = 1'b1;
    @(negedge clk);
    smp_start = 1'b0;
  endtask

  // Load a scene, sample it and check every record
  task automatic job(string name, scene_e scene, int entries, int count, int first, int ready,
                     bit measure);
    longint unsigned started;
    string note;
    longint unsigned cycles;
    int limit;
    make_cloud(scene, entries);
    capture_index = SLOT_W'(first);
    acc_pct = 30;
    spare_row = (entries + 2 * LANES - 1) / (2 * LANES);
    load(entries);
    spare_row = STORE_ROWS;
    if (entries <= 3000) check_layout(entries);
    reference(entries, count, first);
    ready_pct = ready;
    records_this_job = 0;
    done_pulses = 0;
    repeat (rand_range(rng_data, 1, 3)) @(negedge clk);
    start(entries, count, first);
    started = cycle - 1;
    while (!smp_done) begin
      @(posedge clk);
      if (cycle > WATCHDOG) begin
        $display("cycle %0d: FAIL %s, cycle watchdog", cycle, name);
        $display("tb_ty_fps_lanes: FAIL");
        $finish;
      end
    end
    cycles = cycle - started;
    @(negedge clk);
    @(negedge clk);
    if (records_this_job != count)
      fail($sformatf("%s: %0d records, expected %0d", name, records_this_job, count));
    if (done_pulses != 1) fail($sformatf("%s: %0d done pulses", name, done_pulses));
    if (!smp_idle) fail($sformatf("%s: not idle after done", name));
    limit = ((entries + LANES - 1) / LANES + SAMPLE_OVERHEAD) * count;
    note  = (ready == 100) ? "" : " (backpressure)";
    $display("%s: C=%0d T=%0d first=%0d, %0d cycles, %.1f a sample against %0d%s", name, entries,
             count, first, cycles, real'(cycles) / count, limit / count, note);
    if (measure && cycles > limit)
      fail($sformatf("%s: %0d cycles over the limit of %0d", name, cycles, limit));
    jobs++;
  endtask

  // Start a job, end it with a stop in mid-iteration, and check it goes quiet
  task automatic stopped_job(scene_e scene, int entries, int count, int first, int wait_cycles,
                             bit use_reset = 1'b0);
    make_cloud(scene, entries);
    capture_index = SLOT_W'(first);
    load(entries);
    reference(entries, count, first);
    ready_pct = 50;
    start(entries, count, first);
    repeat (wait_cycles) @(negedge clk);
    if (use_reset) begin
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
    end else begin
      stop = 1'b1;
      @(negedge clk);
      stop = 1'b0;
    end
    expect_q.delete();
    repeat (STOP_LIMIT) @(negedge clk);
    expect_quiet = 1'b1;
    repeat (40) @(negedge clk);
    expect_quiet = 1'b0;
    if (use_reset) $display("reset after %0d cycles: quiet", wait_cycles);
    else $display("stop after %0d cycles: quiet", wait_cycles);
  endtask

  task automatic reset_pulse();
    @(negedge clk);
    rst_n = 1'b0;
    app_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic int pick_first(int entries);
    return int'(rand_range(rng_data, 0, entries - 1));
  endfunction

  initial begin
    string suite;
    rng_data  = rng_init(1);
    rng_ready = rng_init(2);
    rng_acc   = rng_init(3);
    if (!$value$plusargs("suite=%s", suite)) suite = "basic";
    $display("tb_ty_fps_lanes: suite %s", suite);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (suite)
      "basic": begin
        job("one entry", SCENE_RANDOM, 1, 1, 0, 100, 1'b0);
        job("two entries", SCENE_RANDOM, 2, 2, 1, 40, 1'b0);
        job("random cloud", SCENE_RANDOM, 1000, 40, pick_first(1000), 100, 1'b0);
        job("all samples", SCENE_RANDOM, 97, 97, pick_first(97), 50, 1'b0);
        job("identical points", SCENE_SAME, 77, 77, 5, 70, 1'b0);
        job("many ties", SCENE_SMALL, 300, 120, pick_first(300), 60, 1'b0);
        job("int16 corners", SCENE_CORNERS, 60, 60, pick_first(60), 50, 1'b0);
        job("one row", SCENE_RANDOM, 64, 64, 63, 100, 1'b0);
        job("half row", SCENE_RANDOM, 33, 20, 32, 30, 1'b0);
        stopped_job(SCENE_RANDOM, 500, 50, 7, 45);
        for (int w = 30; w < 42; w++) stopped_job(SCENE_RANDOM, 300, 10, w, w);
        job("after stop", SCENE_RANDOM, 200, 30, pick_first(200), 80, 1'b0);
        stopped_job(SCENE_RANDOM, 130, 130, 0, 300);
        reset_pulse();
        job("after reset", SCENE_SMALL, 95, 95, 94, 100, 1'b0);
        stopped_job(SCENE_CORNERS, 700, 40, 3, 250, 1'b1);
        job("after reset in sampling", SCENE_RANDOM, 150, 20, 149, 100, 1'b0);
        stopped_load(300, 77);
        job("after stop in load", SCENE_RANDOM, 129, 50, 128, 60, 1'b0);
        acc_port_test(400);
      end
      "rate": begin
        job("rate 1024", SCENE_RANDOM, 1024, 24, pick_first(1024), 100, 1'b1);
        job("rate 2080", SCENE_LINE, 2080, 12, pick_first(2080), 100, 1'b1);
        job("rate 16384", SCENE_RANDOM, 16384, 4, pick_first(16384), 100, 1'b1);
        job("full store, backpressure", SCENE_SMALL, 16384, 3, 16383, 20, 1'b0);
      end
      "random": begin
        for (int k = 0; k < 6; k++) begin
          int entries;
          int count;
          scene_e scene;
          entries = int'(rand_range(rng_data, 1, 2500));
          count   = int'(rand_range(rng_data, 1, (entries < 60) ? entries : 60));
          scene   = scene_e'(rand_range(rng_data, 0, 4));
          job($sformatf("random job %0d", k), scene, entries, count, pick_first(entries),
              int'(rand_range(rng_data, 20, 100)), 1'b0);
          if (chance(rng_data, 30)) begin
            stopped_job(scene, entries, count, pick_first(entries), int'(rand_range(rng_data, 1, 200
                        )));
          end
        end
      end
      default: fail($sformatf("unknown suite %s", suite));
    endcase

    $display("%0d jobs, %0d records checked, %0d append stall cycles", jobs, records_checked,
             app_stall_cycles);
    if (errors == 0 && records_checked > 0) $display("tb_ty_fps_lanes: PASS");
    else $display("tb_ty_fps_lanes: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
