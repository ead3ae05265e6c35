// Voxel pass testbench

module tb_ty_fps_vox;
  import ty_fps_pkg::*;

  // Figures of the interface specification
  localparam int unsigned CLEAR_CYCLES = 4096;
  localparam int unsigned TABLE_BUCKETS = 4096;
  localparam int unsigned BUCKET_WAYS = 4;
  localparam int unsigned STASH_ENTRIES = 16;
  localparam int unsigned VOXEL_LIMIT = 16384;
  localparam real RATE_TARGET = 0.95;

  // Cycles a pass may take beyond one a point before the watchdog ends the run
  localparam int unsigned WATCHDOG_SLACK = 20000;

  // Cycles from the first pair taken to done beyond one a point and the stalls, at full rate
  localparam int PIPE_CYCLES = 8;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     start = 1'b0;
  logic                     stop = 1'b0;
  logic       [ EDGE_W-1:0] edge_exp = '0;
  logic       [INDEX_W-1:0] start_index = '0;
  logic                     pair_valid = 1'b0;
  logic                     pair_ready;
  pair_t                    pair = '0;
  logic                     pt_valid;
  logic                     pt_ready = 1'b0;
  vox_point_t               pt;
  logic                     done;
  logic                     full;
  logic       [   SLOT_W:0] voxels;
  logic       [ SLOT_W-1:0] start_slot;
  logic                     clearing;
  logic                     stall;

  always #1 clk = ~clk;

  ty_fps_vox u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_stop       (stop),
      .i_edge_exp   (edge_exp),
      .i_start_index(start_index),
      .i_pair_valid (pair_valid),
      .o_pair_ready (pair_ready),
      .i_pair       (pair),
      .o_pt_valid   (pt_valid),
      .i_pt_ready   (pt_ready),
      .o_pt         (pt),
      .o_done       (done),
      .o_full       (full),
      .o_voxels     (voxels),
      .o_start_slot (start_slot),
      .o_clearing   (clearing),
      .o_stall      (stall)
  );

  // Reference hash rows, from splitmix64 as the specification defines it
  logic       [       11:0] hash_rows   [2][KEY_W];

  function automatic logic [63:0] mix64(input logic [63:0] seed);
    logic [63:0] z;
    z = seed + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int ref_bucket(logic [KEY_W-1:0] key, int choice);
    logic [11:0] bucket = '0;
    for (int i = 0; i < KEY_W; i++) if (key[i]) bucket ^= hash_rows[choice][i];
    return int'(bucket);
  endfunction

  function automatic logic [KEY_W-1:0] ref_key(point_t p, int edge_bits);
    logic signed [15:0] x = p.x;
    logic signed [15:0] y = p.y;
    logic signed [15:0] z = p.z;
    return {16'(z >>> edge_bits), 16'(y >>> edge_bits), 16'(x >>> edge_bits)};
  endfunction

  // Points of the pass and what the reference expects of them
  point_t pass_pts[$];
  int exp_slot[$];
  bit exp_first[$];
  int exp_full_at;
  int exp_voxels;
  int exp_stash;

  // Apply the placement rule in input order
  function automatic void ref_pass(int edge_bits);
    int slot_of[logic [KEY_W-1:0]];
    int count0[TABLE_BUCKETS];
    int count1[TABLE_BUCKETS];
    int stash_used = 0;
    int v = 0;
    exp_slot.delete();
    exp_first.delete();
    exp_full_at = -1;
    foreach (count0[b]) begin
      count0[b] = 0;
      count1[b] = 0;
    end
    foreach (pass_pts[i]) begin
      logic [KEY_W-1:0] key;
      int b0;
      int b1;
      key = ref_key(pass_pts[i], edge_bits);
      if (slot_of.exists(key)) begin
        exp_slot.push_back(slot_of[key]);
        exp_first.push_back(1'b0);
        continue;
      end
      b0 = ref_bucket(key, 0);
      b1 = ref_bucket(key, 1);
      if (v == VOXEL_LIMIT) begin
        exp_full_at = i;
        break;
      end
      if (count0[b0] == BUCKET_WAYS && count1[b1] == BUCKET_WAYS) begin
        if (stash_used == STASH_ENTRIES) begin
          exp_full_at = i;
          break;
        end
        stash_used++;
      end else if (count0[b0] <= count1[b1]) begin
        count0[b0]++;
      end else begin
        count1[b1]++;
      end
      slot_of[key] = v;
      exp_slot.push_back(v);
      exp_first.push_back(1'b1);
      v++;
    end
    exp_voxels = v;
    exp_stash  = stash_used;
  endfunction

  // Keys with the same buckets as zero in the tables set in table_mask, by Gaussian elimination
  // over GF(2), since the hash is linear
  function automatic void null_space(int table_mask, ref logic [KEY_W-1:0] basis[$],
                                     input int bucket_bits = 12);
    logic [KEY_W-1:0] rows[$];
    int pivots[$];
    int r = 0;
    basis.delete();
    for (int t = 0; t < 2; t++) begin
      if (!table_mask[t]) continue;
      for (int j = 0; j < bucket_bits; j++) begin
        logic [KEY_W-1:0] mask;
        for (int i = 0; i < KEY_W; i++) mask[i] = hash_rows[t][i][j];
        rows.push_back(mask);
      end
    end
    for (int c = 0; c < KEY_W && r < rows.size(); c++) begin
      int p = -1;
      for (int i = r; i < rows.size(); i++) begin
        if (rows[i][c] && p < 0) p = i;
      end
      if (p < 0) continue;
      begin
        logic [KEY_W-1:0] swap = rows[r];
        rows[r] = rows[p];
        rows[p] = swap;
      end
      for (int i = 0; i < rows.size(); i++) if (i != r && rows[i][c]) rows[i] ^= rows[r];
      pivots.push_back(c);
      r++;
    end
    for (int f = 0; f < KEY_W; f++) begin
      logic [KEY_W-1:0] v;
      if (f inside {pivots}) continue;
      v = '0;
      v[f] = 1'b1;
      foreach (pivots[k]) if (rows[k][f]) v[pivots[k]] = 1'b1;
      basis.push_back(v);
    end
  endfunction

  // Run state and scoreboard
  longint cycle = 0;
  int errors = 0;
  int out_count = 0;
  bit scoring = 1'b0;
  int ready_pct = 100;
  int stall_cycles = 0;
  int done_pulses = 0;
  int full_pulses = 0;
  longint done_at = 0;
  longint full_at_cycle = 0;
  longint first_take_at = -1;
  int clear_run = 0;
  int clear_runs = 0;
  int reset_edges = 0;
  bit stop_before = 1'b0;
  string pass_name = "";

  task automatic fail(string text);
    errors++;
    if (errors <= 40) $display("cycle %0d: %s: FAIL %s", cycle, pass_name, text);
  endtask

  // Score every point handed on, and watch the pulses and the clear
  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    stop_before <= rst_n && stop;
    if (!rst_n) begin
      if (reset_edges > 0 && (pt_valid || pair_ready || done || full)) begin
        fail("output high in reset");
      end
    end else begin
      if (pair_valid && pair_ready && first_take_at < 0) first_take_at = cycle;
      if (stall) stall_cycles++;
      if (done) begin
        done_pulses++;
        done_at = cycle;
      end
      if (full) begin
        full_pulses++;
        full_at_cycle = cycle;
      end
      if (clearing) begin
        clear_run++;
      end else if (clear_run > 0) begin
        clear_runs++;
        if (clear_run != CLEAR_CYCLES) fail($sformatf("clear ran %0d cycles", clear_run));
        clear_run = 0;
      end
      // The pass acts on a stop at the edge: from the cycle after a stop cycle it offers nothing,
      // and in a stop's later cycles it takes every pair. A point offered in a stop is dropped.
      if (stop_before && pt_valid) fail("point offered after a stop cycle");
      if (stop_before && stop && !pair_ready) fail("pair not taken in a stop's second cycle");
      if (pt_valid && pt_ready && !stop) begin
        if (!scoring) begin
          fail("point with no pass");
        end else if (out_count >= exp_slot.size()) begin
          fail($sformatf("point %0d beyond the %0d expected", pt.index, exp_slot.size()));
        end else begin
          automatic int n = out_count;
          if (pt.index != INDEX_W'(n) || pt.slot != SLOT_W'(exp_slot[n]) ||
              pt.first != exp_first[n] || pt.point != pass_pts[n] ||
              pt.last != (n == pass_pts.size() - 1)) begin
            fail($sformatf(
                 "point %0d: got index %0d slot %0d first %0b last %0b, expected slot %0d first %0b",
                 n, pt.index, pt.slot, pt.first, pt.last, exp_slot[n], exp_first[n]));
          end
        end
        out_count++;
      end
    end
  end

  // Offer random output backpressure
  always @(negedge clk) pt_ready <= ($urandom_range(99) < ready_pct);

  // Feed the pass as pairs, two points a beat or one at 16-byte stride, with random gaps
  task automatic drive(bit stride16, int gap_pct);
    int i = 0;
    while (i < pass_pts.size()) begin
      pair_t p;
      int lanes;
      lanes = (stride16 || i == pass_pts.size() - 1) ? 1 : 2;
      p = '0;
      p.index = INDEX_W'(i);
      p.point[0] = pass_pts[i];
      p.valid[0] = 1'b1;
      if (lanes == 2) begin
        p.point[1] = pass_pts[i+1];
        p.valid[1] = 1'b1;
      end
      p.last = (i + lanes == pass_pts.size());
      while ($urandom_range(99) < gap_pct) @(negedge clk);
      pair_valid = 1'b1;
      pair = p;
      do @(posedge clk); while (!(pair_ready && rst_n && !stop));
      @(negedge clk);
      pair_valid = 1'b0;
      pair = '0;
      i += lanes;
    end
  endtask

  // Wait for the clear to end, then start at once
  task automatic wait_clear();
    int waited = 0;
    @(negedge clk);
    while (clearing) begin
      @(negedge clk);
      waited++;
      if (waited > CLEAR_CYCLES + 2) begin
        fail("clear did not end");
        return;
      end
    end
  endtask

  // Run one pass against the reference. A pass ends by done, full, stop after stop_after points
  // or a reset after stop_after points.
  task automatic run_pass(string name, int edge_bits, int ready, int gap_pct, bit stride16,
                          int stop_after = -1, bit reset_instead = 1'b0, int measure = 0,
                          bit stop_in_clear = 1'b0);
    int n = pass_pts.size();
    int s = $urandom_range(n - 1);
    longint limit;
    bit ended = 1'b0;
    pass_name = name;
    ref_pass(edge_bits);
    $display("pass %s: %0d points, edge %0d, %0d voxels expected, %0d in the stash, %s", name, n,
             edge_bits, exp_voxels, exp_stash,
             (exp_full_at >= 0) ? $sformatf("VOXEL_FULL at point %0d", exp_full_at) : "no VOXEL_FULL");
    wait_clear();

    // Start in the first cycle after the clear
    ready_pct = ready;
    edge_exp <= EDGE_W'(edge_bits);
    start_index <= INDEX_W'(s);
    start <= 1'b1;
    out_count = 0;
    scoring = 1'b1;
    done_pulses = 0;
    full_pulses = 0;
    stall_cycles = 0;
    first_take_at = -1;
    @(negedge clk);
    start <= 1'b0;
    limit = cycle + longint'(n) * 4 + WATCHDOG_SLACK;

    // Feed the pairs in the background until the pass ends
    fork
      drive(stride16, gap_pct);
    join_none
    while (!ended) begin
      @(negedge clk);
      if (cycle > limit) begin
        fail("watchdog: the pass did not end");
        ended = 1'b1;
      end else if (stop_after >= 0 && out_count >= stop_after) begin
        ended = 1'b1;
      end else if (done_pulses > 0 || full_pulses > 0) begin
        ended = 1'b1;
      end
    end

    if (full_pulses > 0) begin
      // Points before the full one still leave; then the pass is stopped
      repeat (20) @(negedge clk);
      disable fork;
      ready_pct = 100;
      repeat (20) @(negedge clk);
      if (exp_full_at < 0) fail("VOXEL_FULL with none expected");
      else if (out_count != exp_full_at) fail($sformatf("%0d points before VOXEL_FULL, expected %0d",
                                                        out_count, exp_full_at));
      if (full_pulses != 1) fail($sformatf("%0d full pulses", full_pulses));
      if (done_pulses != 0) fail("done after full");
      do_stop();
      $display("pass %s: VOXEL_FULL after %0d points", name, out_count);
    end else if (done_pulses > 0) begin
      disable fork;
      if (exp_full_at >= 0) fail("done where VOXEL_FULL was expected");
      if (out_count != n) fail($sformatf("done after %0d of %0d points", out_count, n));
      if (voxels != (SLOT_W + 1)'(exp_voxels)) fail($sformatf("%0d voxels, expected %0d", voxels,
                                                              exp_voxels));
      if (start_slot != SLOT_W'(exp_slot[s])) fail($sformatf("start slot %0d, expected %0d",
                                                             start_slot, exp_slot[s]));
      @(negedge clk);
      if (!clearing) fail("no clear after done");
      if (done_pulses != 1) fail($sformatf("%0d done pulses", done_pulses));
      if (measure > 0) begin
        longint cycles = done_at - first_take_at;
        real rate = real'(n) / real'(cycles);
        $display("pass %s: %0d points in %0d cycles, %.3f points a cycle, %0d stall cycles", name,
                 n, cycles, rate, stall_cycles);
        if (cycles - n - stall_cycles > PIPE_CYCLES || cycles - n - stall_cycles < 0) begin
          fail($sformatf("%0d cycles beyond the points and stalls", cycles - n - stall_cycles));
        end
        if (measure > 1 && rate < RATE_TARGET) begin
          fail($sformatf("rate %.3f below %.2f", rate, RATE_TARGET));
        end
      end else begin
        $display("pass %s: done, %0d voxels, %0d stall cycles", name, voxels, stall_cycles);
      end
      if (stop_in_clear) begin
        // A stop with no pass running must leave the clear alone
        repeat ($urandom_range(3000)) @(negedge clk);
        stop <= 1'b1;
        @(negedge clk);
        stop <= 1'b0;
        if (!clearing) fail("clear ended early after a stop");
      end
    end else if (stop_after >= 0) begin
      disable fork;
      if (reset_instead) begin
        pair_valid = 1'b0;
        rst_n <= 1'b0;
        repeat (3) @(negedge clk);
        rst_n <= 1'b1;

        // Offer a pair in the first cycle after reset; with no pass started it must wait, and a
        // stop with no pass running withdraws it without touching the clear
        pair = '{valid: 2'b11, default: '0};
        pair_valid = 1'b1;
        @(posedge clk);
        if (pair_ready) fail("pair taken in the first cycle after reset");
        if (!clearing) fail("no clear in the first cycle after reset");
        @(negedge clk);
        pair_valid = 1'b0;
        stop <= 1'b1;
        @(negedge clk);
        stop <= 1'b0;
        $display("pass %s: reset after %0d points", name, out_count);
      end else begin
        do_stop();
        $display("pass %s: stopped after %0d points", name, out_count);
      end
    end else begin
      disable fork;
    end
    pair_valid = 1'b0;
    scoring = 1'b0;
    ready_pct = 100;
  endtask

  // Stop for one to three cycles, then expect the clear
  task automatic do_stop();
    int cycles = 1 + $urandom_range(2);
    // Drop a waiting pair at the stop, as the reader may, or offer one to be dropped
    if ($urandom_range(1)) begin
      pair_valid = 1'b0;
    end else begin
      if (!pair_valid) pair = '{valid: 2'b01, default: '0};
      pair_valid = 1'b1;
    end
    stop <= 1'b1;
    @(negedge clk);
    if (!clearing) fail("no clear after stop");
    repeat (cycles - 1) @(negedge clk);
    stop <= 1'b0;
    pair_valid = 1'b0;
    @(negedge clk);
  endtask

  // Scenes
  function automatic point_t make_point(int x, int y, int z);
    point_t p;
    p.x = 16'(x);
    p.y = 16'(y);
    p.z = 16'(z);
    return p;
  endfunction

  function automatic point_t key_point(logic [KEY_W-1:0] key);
    point_t p;
    p.x = key[15:0];
    p.y = key[31:16];
    p.z = key[47:32];
    return p;
  endfunction

  function automatic int clamp16(int v);
    return (v > 32767) ? 32767 : (v < -32768) ? -32768 : v;
  endfunction

  // Rows of a scan: x sweeps slowly, y and z drift
  function automatic void scene_scan(int rows, int span);
    pass_pts.delete();
    for (int r = 0; r < rows; r++) begin
      int y = r * 53 - 200;
      int z = $urandom_range(40);
      for (int x = -span; x < span; x += 1 + $urandom_range(2)) begin
        if ($urandom_range(99) < 3) y += $urandom_range(2) - 1;
        pass_pts.push_back(make_point(x, y + $urandom_range(3), z + $urandom_range(3)));
      end
    end
  endfunction

  // A raster of new voxels at edge 0, one a point
  function automatic void scene_raster(int width, int height, int z);
    pass_pts.delete();
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) pass_pts.push_back(make_point(x - width / 2, y - height / 2, z));
    end
  endfunction

  function automatic void scene_random(int n, int range);
    pass_pts.delete();
    repeat (n) begin
      pass_pts.push_back(make_point($urandom_range(2 * range) - range,
                                    $urandom_range(2 * range) - range,
                                    $urandom_range(2 * range) - range));
    end
  endfunction

  // Distinct random keys at edge 0, some repeated, then one more new key
  function automatic void scene_capacity(int voxels_wanted, int repeat_pct, bit one_more);
    bit seen[logic [KEY_W-1:0]];
    logic [KEY_W-1:0] keys[$];
    pass_pts.delete();
    while (keys.size() < voxels_wanted + int'(one_more)) begin
      logic [KEY_W-1:0] key = KEY_W'({$urandom(), $urandom()});
      if (seen.exists(key)) continue;
      seen[key] = 1'b1;
      keys.push_back(key);
    end
    for (int i = 0; i < voxels_wanted; i++) begin
      pass_pts.push_back(key_point(keys[i]));
      if ($urandom_range(99) < repeat_pct) pass_pts.push_back(key_point(keys[$urandom_range(i)]));
    end
    if (one_more) begin
      pass_pts.push_back(key_point(keys[voxels_wanted]));
      pass_pts.push_back(key_point(keys[0]));
    end
  endfunction

  // Keys that share both buckets, back to back with repeats and other keys between them
  function automatic void scene_collide(int choices, int colliding, int others);
    logic [KEY_W-1:0] basis[$];
    logic [KEY_W-1:0] base = KEY_W'({$urandom(), $urandom()});
    logic [KEY_W-1:0] keys[$];
    bit seen[logic [KEY_W-1:0]];
    null_space((choices == 2) ? 3 : 1, basis);
    while (keys.size() < colliding) begin
      logic [KEY_W-1:0] key = base;
      foreach (basis[k]) if ($urandom_range(1)) key ^= basis[k];
      if (seen.exists(key)) continue;
      seen[key] = 1'b1;
      if (ref_bucket(key, 0) != ref_bucket(base, 0)) $fatal(1, "null space key moved bucket 0");
      if (choices == 2 && ref_bucket(key, 1) != ref_bucket(base, 1)) begin
        $fatal(1, "null space key moved bucket 1");
      end
      keys.push_back(key);
    end
    pass_pts.delete();
    foreach (keys[i]) begin
      pass_pts.push_back(key_point(keys[i]));
      case ($urandom_range(3))
        0: pass_pts.push_back(key_point(keys[i]));
        1: pass_pts.push_back(key_point(keys[$urandom_range(i)]));
        2: if (others > 0) pass_pts.push_back(key_point(KEY_W'({$urandom(), $urandom()})));
        default: ;
      endcase
    end
    repeat (others) pass_pts.push_back(key_point(KEY_W'({$urandom(), $urandom()})));
  endfunction

  // Keys whose buckets share their low bucket bits in each table, so they sit in one bank (4 bits)
  // or in a few buckets of it (more bits), and reads and writes meet
  function automatic void scene_one_bank(int n, int repeat_pct, int shared_bits = 4,
                                         int distinct = 0);
    logic [KEY_W-1:0] basis[$];
    logic [KEY_W-1:0] base = KEY_W'({$urandom(), $urandom()});
    logic [KEY_W-1:0] keys[$];
    int modulus = 1 << shared_bits;
    null_space(3, basis, shared_bits);
    pass_pts.delete();
    repeat (n) begin
      logic [KEY_W-1:0] key = base;
      foreach (basis[k]) if ($urandom_range(1)) key ^= basis[k];
      if ((ref_bucket(key, 0) ^ ref_bucket(base, 0)) % modulus != 0 ||
          (ref_bucket(key, 1) ^ ref_bucket(base, 1)) % modulus != 0) begin
        $fatal(1, "key left its bank");
      end
      if (keys.size() > 0 && ($urandom_range(99) < repeat_pct ||
                              (distinct > 0 && keys.size() >= distinct))) begin
        key = keys[$urandom_range(keys.size() - 1)];
      end else begin
        keys.push_back(key);
      end
      pass_pts.push_back(key_point(key));
    end
  endfunction

  // Groups that make consecutive new keys pick one bucket of table 0: four keys fill bucket Y of
  // table 1 and bucket W of table 0 to two each, then keys of buckets (X, Y) all go to X
  function automatic void scene_merge(int groups);
    logic [KEY_W-1:0] both[$];
    logic [KEY_W-1:0] second[$];
    null_space(3, both);
    null_space(2, second);
    pass_pts.delete();
    repeat (groups) begin
      logic [KEY_W-1:0] a = KEY_W'({$urandom(), $urandom()});
      logic [KEY_W-1:0] b = a;
      logic [KEY_W-1:0] keys[$];
      foreach (second[k]) if ($urandom_range(1)) b ^= second[k];
      if (ref_bucket(b, 1) != ref_bucket(a, 1)) $fatal(1, "merge group left bucket Y");
      if (ref_bucket(b, 0) == ref_bucket(a, 0)) continue;
      for (int i = 0; i < 8; i++) begin
        logic [KEY_W-1:0] key = (i < 4) ? b : a;
        foreach (both[k]) if ($urandom_range(1)) key ^= both[k];
        if (key inside {keys}) continue;
        keys.push_back(key);
        pass_pts.push_back(key_point(key));
      end
      repeat (4) pass_pts.push_back(key_point(keys[$urandom_range(keys.size() - 1)]));
    end
  endfunction

  // Coordinates at the int16 extremes
  function automatic void scene_edges(int n);
    int values[] = '{-32768, -32767, -16384, -2, -1, 0, 1, 2, 16383, 32766, 32767};
    pass_pts.delete();
    repeat (n) begin
      pass_pts.push_back(make_point(values[$urandom_range(values.size() - 1)],
                                    values[$urandom_range(values.size() - 1)],
                                    values[$urandom_range(values.size() - 1)]));
    end
  endfunction

  // Long runs of one key, then two keys of one bucket in turn
  function automatic void scene_same_key();
    logic [KEY_W-1:0] basis[$];
    logic [KEY_W-1:0] a = KEY_W'({$urandom(), $urandom()});
    logic [KEY_W-1:0] b;
    null_space(1, basis);
    b = a ^ basis[0];
    pass_pts.delete();
    repeat (300) pass_pts.push_back(key_point(a));
    repeat (200) begin
      pass_pts.push_back(key_point(a));
      pass_pts.push_back(key_point(b));
    end
    for (int i = 1; i < basis.size(); i++) begin
      repeat (1 + $urandom_range(2)) pass_pts.push_back(key_point(a ^ basis[i]));
    end
  endfunction

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < KEY_W; i++) hash_rows[t][i] = 12'(mix64(64'(64 * t + i)));
    end
    $display("tb_ty_fps_vox: seed %0d", seed);

    // Leave reset; the clear starts at once
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    if (!clearing) fail("no clear in the first cycle after reset");

    scene_scan(2, 2400);
    run_pass("scan", 4, 100, 0, 1'b0, .measure(2));
    scene_raster(128, 128, $urandom_range(1000));
    run_pass("raster", 0, 100, 0, 1'b0, .measure(2));
    scene_scan(1, 1600);
    run_pass("scan_backpressure", 3, 60, 20, 1'b1);
    scene_random(3000, 60);
    run_pass("random", 3, 70, 10, 1'b0);
    scene_random(3000, 30000);
    run_pass("random_new_keys", 0, 100, 0, 1'b0);
    scene_one_bank(1500, 10);
    run_pass("one_bank", 0, 100, 0, 1'b1, .measure(1));
    scene_one_bank(400, 40, 10, 44);
    run_pass("few_buckets", 0, 100, 0, 1'b1, .measure(1));
    scene_merge(60);
    run_pass("merge", 0, 100, 0, 1'b0);
    scene_same_key();
    run_pass("same_key", 0, 80, 0, 1'b0);
    scene_collide(1, 12, 40);
    run_pass("same_bucket", 0, 90, 0, 1'b0);
    scene_collide(2, 24, 20);
    run_pass("both_buckets_and_stash", 0, 100, 0, 1'b0);
    scene_collide(2, 30, 10);
    run_pass("stash_overflow", 0, 75, 0, 1'b0);
    scene_edges(400);
    run_pass("edge_0", 0, 85, 5, 1'b0);
    scene_edges(400);
    run_pass("edge_15", 15, 85, 5, 1'b1);
    scene_random(2000, 2000);
    run_pass("stop", 2, 80, 10, 1'b0, .stop_after(700));
    scene_random(1500, 1000);
    run_pass("after_stop", 2, 80, 10, 1'b0, .stop_in_clear(1'b1));
    scene_scan(1, 1200);
    run_pass("slow_consumer", 2, 15, 0, 1'b0);
    scene_random(2000, 2000);
    run_pass("reset", 2, 80, 10, 1'b0, .stop_after(900), .reset_instead(1'b1));
    scene_random(1500, 1000);
    run_pass("after_reset", 2, 80, 10, 1'b0);
    scene_capacity(VOXEL_LIMIT, 8, 1'b1);
    run_pass("capacity", 0, 90, 0, 1'b0);
    wait_clear();

    if (clear_runs == 0) fail("no clear was seen to end");
    if (errors == 0) $display("tb_ty_fps_vox: PASS");
    else $display("tb_ty_fps_vox: FAIL with %0d errors", errors);
    $finish;
  end

endmodule

// Check both choice tables against the properties of their proof, the callers' rules included.
// The sweep over every bucket is left to the proof, because it costs 4,096 compares a cycle.
bind ty_fps_vox_table fv_fps_table_props #(
    .BUFFER_DEPTH(BUFFER_DEPTH),
    .SWEEP       (1'b0)
) u_table_props (
    .*
);
