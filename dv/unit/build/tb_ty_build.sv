// Build job unit testbench

module tb_ty_build;
  import ty_pta_pkg::*;

  localparam int unsigned JOB_CYCLES = 400000;
  localparam int unsigned COUNT_LATENCY = 64;
  localparam addr_t SRC_REGION = 40'h01_0010_0000;
  localparam addr_t AUX_REGION = 40'h01_0020_0000;
  localparam addr_t COORD_REGION = 40'h01_0040_0000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic flush = 1'b0;
  logic start = 1'b0;
  job_cfg_t cfg;

  always #1 i_clk = !i_clk;

  logic      done;
  logic      err_valid;
  error_e    err_code;
  logic      pt_req_valid;
  logic      pt_req_ready = 1'b0;
  rd_req_t   pt_req;
  logic      pt_beat_valid = 1'b0;
  logic      rk_req_valid;
  logic      rk_req_ready = 1'b0;
  rd_req_t   rk_req;
  logic      rk_beat_valid = 1'b0;
  rd_beat_t  rd_beat;
  logic      slot_req_valid;
  logic      slot_req_ready = 1'b0;
  wr_req_t   slot_req;
  logic      slot_beat_valid;
  logic      slot_beat_ready = 1'b0;
  wr_beat_t  slot_beat;
  logic      slot_pending = 1'b0;
  logic      crd_req_valid;
  logic      crd_req_ready = 1'b0;
  wr_req_t   crd_req;
  logic      crd_beat_valid;
  logic      crd_beat_ready = 1'b0;
  wr_beat_t  crd_beat;
  logic      hash_clear;
  logic      hash_req_valid;
  logic      hash_req_ready = 1'b0;
  hash_req_t hash_req;
  logic      hash_rsp_valid = 1'b0;
  logic      hash_rsp_ready;
  count_t    hash_rsp_data;
  logic      hash_full = 1'b0;
  logic      walk_start;
  logic      walk_done = 1'b0;
  logic      walk_overflow = 1'b0;

  ty_build u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (flush),
      .i_start          (start),
      .i_cfg            (cfg),
      .o_done           (done),
      .o_err_valid      (err_valid),
      .o_err_code       (err_code),
      .o_pt_req_valid   (pt_req_valid),
      .i_pt_req_ready   (pt_req_ready),
      .o_pt_req         (pt_req),
      .i_pt_beat_valid  (pt_beat_valid),
      .i_pt_beat        (rd_beat),
      .o_rk_req_valid   (rk_req_valid),
      .i_rk_req_ready   (rk_req_ready),
      .o_rk_req         (rk_req),
      .i_rk_beat_valid  (rk_beat_valid),
      .i_rk_beat        (rd_beat),
      .o_slot_req_valid (slot_req_valid),
      .i_slot_req_ready (slot_req_ready),
      .o_slot_req       (slot_req),
      .o_slot_beat_valid(slot_beat_valid),
      .i_slot_beat_ready(slot_beat_ready),
      .o_slot_beat      (slot_beat),
      .i_slot_pending   (slot_pending),
      .o_crd_req_valid  (crd_req_valid),
      .i_crd_req_ready  (crd_req_ready),
      .o_crd_req        (crd_req),
      .o_crd_beat_valid (crd_beat_valid),
      .i_crd_beat_ready (crd_beat_ready),
      .o_crd_beat       (crd_beat),
      .o_hash_clear     (hash_clear),
      .o_hash_req_valid (hash_req_valid),
      .i_hash_req_ready (hash_req_ready),
      .o_hash_req       (hash_req),
      .i_hash_rsp_valid (hash_rsp_valid),
      .o_hash_rsp_ready (hash_rsp_ready),
      .i_hash_rsp_data  (hash_rsp_data),
      .i_hash_full      (hash_full),
      .o_walk_start     (walk_start),
      .i_walk_done      (walk_done),
      .i_walk_overflow  (walk_overflow)
  );

  // Knobs
  int unsigned rd_ready_pct = 70;
  int unsigned rd_beat_pct = 80;
  int unsigned rd_lat_max = 30;
  int unsigned wr_ready_pct = 70;
  int unsigned hash_ready_pct = 80;
  int unsigned hash_rsp_pct = 85;
  int unsigned table_limit = 1 << 30;
  int unsigned full_linger = 0;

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
  logic [7:0] mem    [longint unsigned];
  bit         written[longint unsigned];

  function automatic logic [7:0] mem_byte(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function automatic beat_t mem_beat(addr_t addr);
    beat_t data;
    for (int b = 0; b < AXI_BEAT_BYTES; b++) data[8*b+:8] = mem_byte(longint'(addr) + b);
    return data;
  endfunction

  function automatic logic [31:0] mem_word(longint unsigned addr);
    return {mem_byte(addr + 3), mem_byte(addr + 2), mem_byte(addr + 1), mem_byte(addr)};
  endfunction

  typedef struct {
    addr_t       addr;
    int unsigned len;
    int unsigned beat;
  } wr_burst_t;

  wr_burst_t   slot_q        [$];
  int unsigned slot_resp_due [$];
  addr_t       slot_resp_addr[$];
  int unsigned slot_resp_len [$];
  wr_burst_t   crd_q         [$];

  // Read bursts of both clients, one beat a cycle on the shared bus
  typedef struct {
    int unsigned client;
    addr_t       addr;
    int unsigned len;
    int unsigned beat;
    int unsigned due;
  } rd_burst_t;

  rd_burst_t rd_q                  [2] [$];
  addr_t     rd_lo                 [2];
  addr_t     rd_hi                 [2];
  bit        place_reads_ok = 1'b0;

  function automatic bit overlaps(addr_t a, int unsigned a_len, addr_t b, int unsigned b_len);
    return (a < b + 32 * (b_len + 1)) && (b < a + 32 * (a_len + 1));
  endfunction

  function automatic bit overlaps_slot_write(rd_req_t req);
    foreach (slot_q[k]) if (overlaps(req.addr, req.len, slot_q[k].addr, slot_q[k].len)) return 1'b1;
    foreach (slot_resp_addr[k])
    if (overlaps(req.addr, req.len, slot_resp_addr[k], slot_resp_len[k])) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_rd_req(int unsigned client, rd_req_t req);
    checks++;
    if (req.addr[4:0] != 0)
      fail($sformatf("read %0d address %h not beat aligned", client, req.addr));
    if (int'(req.len) >= AXI_MAX_BEATS) fail($sformatf("read %0d len %0d", client, req.len));
    if (int'(req.addr[11:5]) + int'(req.len) >= 128)
      fail($sformatf("read %0d crosses 4 KiB at %h", client, req.addr));
    if (req.addr < rd_lo[client] || req.addr + 32 * (req.len + 1) > rd_hi[client])
      fail($sformatf("read %0d at %h len %0d outside its array", client, req.addr, req.len));
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_q[0].delete();
      rd_q[1].delete();
      pt_req_ready  <= 1'b0;
      rk_req_ready  <= 1'b0;
      pt_beat_valid <= 1'b0;
      rk_beat_valid <= 1'b0;
    end else begin
      // Accept requests
      if (pt_req_valid && pt_req_ready) begin
        check_rd_req(0, pt_req);
        rd_q[0].push_back('{0, pt_req.addr, pt_req.len, 0, cycle + 2 + $urandom % rd_lat_max});
      end
      if (rk_req_valid && rk_req_ready) begin
        check_rd_req(1, rk_req);
        if (!place_reads_ok) fail("rank read before the walk finished");
        if (overlaps_slot_write(rk_req))
          fail("rank read over a slot write that has no response yet");
        rd_q[1].push_back('{1, rk_req.addr, rk_req.len, 0, cycle + 2 + $urandom % rd_lat_max});
      end
      pt_req_ready  <= chance(rd_ready_pct);
      rk_req_ready  <= chance(rd_ready_pct);

      // Send one beat
      pt_beat_valid <= 1'b0;
      rk_beat_valid <= 1'b0;
      if (chance(rd_beat_pct)) begin
        int unsigned first;
        first = $urandom % 2;
        for (int step = 0; step < 2; step++) begin
          int unsigned client;
          client = (first + step) % 2;
          if (rd_q[client].size() != 0 && rd_q[client][0].due <= cycle) begin
            rd_burst_t burst;
            burst = rd_q[client][0];
            rd_beat.data   <= mem_beat(burst.addr + 32 * burst.beat);
            rd_beat.sub_id <= '0;
            rd_beat.last   <= (burst.beat == burst.len);
            rd_beat.err    <= 1'b0;
            if (client == 0) pt_beat_valid <= 1'b1;
            else rk_beat_valid <= 1'b1;
            if (burst.beat == burst.len) void'(rd_q[client].pop_front());
            else rd_q[client][0].beat = burst.beat + 1;
            break;
          end
        end
      end
    end
  end

  // Write sinks: the request first, then its beats, then a response for slot words

  int unsigned slot_bursts = 0;
  int unsigned crd_bursts = 0;

  task automatic write_beat(wr_beat_t beat, addr_t addr);
    for (int b = 0; b < AXI_BEAT_BYTES; b++) begin
      if (beat.strb[b]) begin
        mem[longint'(addr)+b] = beat.data[8*b+:8];
        written[longint'(addr)+b] = 1'b1;
      end
    end
  endtask

  task automatic check_wr_req(string name, wr_req_t req, int unsigned max_beats);
    checks++;
    if (req.addr[4:0] != 0) fail($sformatf("%s write address %h not beat aligned", name, req.addr));
    if (int'(req.len) >= max_beats) fail($sformatf("%s write len %0d", name, req.len));
    if (int'(req.addr[11:5]) + int'(req.len) >= 128)
      fail($sformatf("%s write crosses 4 KiB at %h", name, req.addr));
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      slot_q.delete();
      crd_q.delete();
      slot_req_ready  <= 1'b0;
      crd_req_ready   <= 1'b0;
      slot_beat_ready <= 1'b0;
      crd_beat_ready  <= 1'b0;
      if (!i_rst_n) begin
        slot_resp_due.delete();
        slot_resp_addr.delete();
        slot_resp_len.delete();
        slot_pending <= 1'b0;
      end
    end else begin
      if (slot_req_valid && slot_req_ready) begin
        check_wr_req("slot", slot_req, WR_MAX_BEATS);
        slot_q.push_back('{slot_req.addr, slot_req.len, 0});
        slot_bursts++;
      end
      if (crd_req_valid && crd_req_ready) begin
        check_wr_req("coordinate", crd_req, 1);
        crd_q.push_back('{crd_req.addr, crd_req.len, 0});
        crd_bursts++;
      end
      if (slot_beat_valid && slot_beat_ready) begin
        wr_burst_t burst;
        burst = slot_q[0];
        if (slot_beat.last != (burst.beat == burst.len)) fail("slot beat last flag wrong");
        write_beat(slot_beat, burst.addr + 32 * burst.beat);
        if (burst.beat == burst.len) begin
          void'(slot_q.pop_front());
          slot_resp_due.push_back(cycle + 1 + $urandom % 40);
          slot_resp_addr.push_back(burst.addr);
          slot_resp_len.push_back(burst.len);
        end else begin
          slot_q[0].beat = burst.beat + 1;
        end
      end
      if (crd_beat_valid && crd_beat_ready) begin
        if (!crd_beat.last) fail("coordinate beat without last");
        if (!(crd_beat.strb inside {32'h0000_00FF, 32'h0000_FF00, 32'h00FF_0000, 32'hFF00_0000}))
          fail($sformatf("coordinate strobe %h", crd_beat.strb));
        write_beat(crd_beat, crd_q[0].addr);
        void'(crd_q.pop_front());
      end
      if (slot_resp_due.size() != 0 && slot_resp_due[0] <= cycle) begin
        void'(slot_resp_due.pop_front());
        void'(slot_resp_addr.pop_front());
        void'(slot_resp_len.pop_front());
      end
      slot_req_ready <= chance(wr_ready_pct);
      crd_req_ready <= chance(wr_ready_pct);
      slot_beat_ready <= (slot_q.size() != 0 || (slot_req_valid && slot_req_ready)) && chance(
          wr_ready_pct
      );
      crd_beat_ready <= (crd_q.size() != 0 || (crd_req_valid && crd_req_ready)) && chance(
          wr_ready_pct
      );
    end
    if (i_rst_n) begin
      slot_pending <= (slot_q.size() != 0) || (slot_resp_due.size() != 0) ||
                      (slot_req_valid && slot_req_ready && !flush);
    end
  end

  // ---------------------------------------------------------------- hash stand-in
  // Counts voxels as the specification's insert does; bases follow first insertion
  int unsigned vox_count          [voxel_key_t];
  int unsigned vox_base           [voxel_key_t];
  voxel_key_t  vox_order          [          $];
  int unsigned rsp_data_q         [          $];
  int unsigned rsp_due_q          [          $];
  bit          table_ready = 1'b0;
  bit          walked = 1'b0;
  int unsigned walk_due = 0;
  bit          walk_busy = 1'b0;
  int unsigned pool_pages = 0;
  int unsigned walk_total = 0;
  int unsigned full_drop_due = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      rsp_data_q.delete();
      rsp_due_q.delete();
      hash_req_ready <= 1'b0;
      hash_rsp_valid <= 1'b0;
      walk_done      <= 1'b0;
      walk_busy = 1'b0;
    end else begin
      walk_done <= 1'b0;
      if (full_drop_due != 0 && cycle >= full_drop_due) begin
        hash_full <= 1'b0;
        full_drop_due = 0;
      end
      if (hash_clear) begin
        vox_count.delete();
        vox_base.delete();
        vox_order.delete();
        // A hash may drop a full flag left from the last build some cycles after the clear
        if (full_linger == 0) hash_full <= 1'b0;
        else full_drop_due = cycle + full_linger;
        table_ready = 1'b1;
        walked = 1'b0;
      end
      if (hash_req_valid && hash_req_ready) begin
        voxel_key_t key;
        key = hash_req.key;
        if (!table_ready) fail("hash request before the clear");
        if (hash_req.op == HOP_INSERT) begin
          if (walked) fail("insert after the walk");
          if (vox_count.exists(key)) begin
            rsp_data_q.push_back(vox_count[key]);
            rsp_due_q.push_back(cycle + 2 + $urandom % 4);
            vox_count[key]++;
          end else if (vox_order.size() >= table_limit) begin
            hash_full <= 1'b1;
          end else begin
            vox_count[key] = 1;
            vox_order.push_back(key);
            rsp_data_q.push_back(0);
            rsp_due_q.push_back(cycle + 2 + $urandom % 4);
          end
        end else begin
          if (!walked) fail("placement lookup before the walk");
          if (!vox_base.exists(key)) begin
            fail($sformatf("placement lookup of unknown voxel %h", key));
            rsp_data_q.push_back(0);
          end else begin
            rsp_data_q.push_back(vox_base[key]);
          end
          rsp_due_q.push_back(cycle + 2 + $urandom % 4);
        end
      end

      // In-order responses, held until taken
      if (hash_rsp_valid && hash_rsp_ready) begin
        void'(rsp_data_q.pop_front());
        void'(rsp_due_q.pop_front());
        hash_rsp_valid <= 1'b0;
      end
      if (rsp_data_q.size() != 0 && rsp_due_q[0] <= cycle &&
          ((hash_rsp_valid && !hash_rsp_ready) || chance(
              hash_rsp_pct
          ))) begin
        hash_rsp_valid <= 1'b1;
        hash_rsp_data  <= count_t'(rsp_data_q[0]);
      end else begin
        hash_rsp_valid <= 1'b0;
      end
      hash_req_ready <= chance(hash_ready_pct) && !hash_full;

      // Allocation walk
      if (walk_start) begin
        if (walk_busy) fail("second walk start");
        if (rsp_data_q.size() != 0) fail("walk started with responses outstanding");
        if (slot_pending) fail("walk started while slot writes are outstanding");
        walk_busy = 1'b1;
        walk_due  = cycle + 5 + $urandom % 30;
      end
      if (walk_busy && cycle >= walk_due) begin
        walk_total = 0;
        foreach (vox_order[v]) begin
          vox_base[vox_order[v]] = walk_total;
          walk_total += (vox_count[vox_order[v]] + 7) / 8;
        end
        walk_busy = 1'b0;
        walked = 1'b1;
        place_reads_ok = 1'b1;
        walk_done <= 1'b1;
        walk_overflow <= (walk_total > pool_pages);
      end
    end
  end

  // Hold the response payload while it waits
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
    hash_rsp_valid && !hash_rsp_ready |=> hash_rsp_valid && $stable(
      hash_rsp_data
  ));

  // ---------------------------------------------------------------- frames
  typedef struct {
    int unsigned n;
    int unsigned edge_exp;
    int unsigned range;
    addr_t       src;
    addr_t       aux;
    addr_t       coord;
    int unsigned pool;
  } frame_t;

  coord_t px[$];
  coord_t py[$];
  coord_t pz[$];

  function automatic coord_t shr(coord_t value, int unsigned e);
    return value >>> e;
  endfunction

  task automatic put_half(longint unsigned addr, logic [15:0] value);
    mem[addr]   = value[7:0];
    mem[addr+1] = value[15:8];
  endtask

  task automatic load_frame(frame_t f);
    px.delete();
    py.delete();
    pz.delete();
    mem.delete();
    written.delete();
    for (int i = 0; i < int'(f.n); i++) begin
      coord_t x, y, z;
      x = coord_t'($signed($urandom % (2 * f.range + 1)) - $signed(f.range));
      y = coord_t'($signed($urandom % (2 * f.range + 1)) - $signed(f.range));
      z = coord_t'($signed($urandom % (f.range + 1)) - $signed(f.range / 2));
      if (i % 7 == 3) begin
        x = -16'sd32768 + coord_t'($urandom % 40);
        y = 16'sd32767 - coord_t'($urandom % 40);
      end
      px.push_back(x);
      py.push_back(y);
      pz.push_back(z);
      put_half(f.src + 8 * i, x);
      put_half(f.src + 8 * i + 2, y);
      put_half(f.src + 8 * i + 4, z);
      put_half(f.src + 8 * i + 6, 16'($urandom));
    end
    rd_lo[0] = f.src;
    rd_hi[0] = f.src + 32 * ((f.n + 3) / 4);
    rd_lo[1] = f.aux;
    rd_hi[1] = f.aux + 32 * ((f.n + 7) / 8);
  endtask

  function automatic voxel_key_t key_of(int i, int unsigned e);
    voxel_key_t key;
    key.x = shr(px[i], e);
    key.y = shr(py[i], e);
    key.z = shr(pz[i], e);
    return key;
  endfunction

  // Expected ranks, counted over the frame in order
  int unsigned exp_rank[$];

  task automatic count_ranks(frame_t f);
    int unsigned seen[voxel_key_t];
    exp_rank.delete();
    for (int i = 0; i < int'(f.n); i++) begin
      voxel_key_t key;
      key = key_of(i, f.edge_exp);
      if (!seen.exists(key)) seen[key] = 0;
      exp_rank.push_back(seen[key]);
      seen[key]++;
    end
  endtask

  // Pass lengths
  int unsigned start_cycle = 0;
  int unsigned walk_start_cycle = 0;
  int unsigned walk_done_cycle = 0;
  int unsigned done_cycle = 0;

  always @(posedge i_clk) begin
    if (start) start_cycle <= cycle;
    if (walk_start) walk_start_cycle <= cycle;
    if (walk_done) walk_done_cycle <= cycle;
    if (done) done_cycle <= cycle;
  end

  // Count pass at the ports, from the first insert to the last slot beat before the walk
  int unsigned first_insert_cycle = 0;
  int unsigned last_slot_beat_cycle = 0;
  bit          insert_seen = 1'b0;

  always @(posedge i_clk) begin
    if (start) insert_seen = 1'b0;
    if (hash_req_valid && hash_req_ready && hash_req.op == HOP_INSERT && !insert_seen) begin
      insert_seen = 1'b1;
      first_insert_cycle <= cycle;
    end
    if (slot_beat_valid && slot_beat_ready && !walked) last_slot_beat_cycle <= cycle;
  end

  // Check the count pass against N plus the pipeline's latency
  task automatic check_count_rate(frame_t f);
    int unsigned span;
    span = last_slot_beat_cycle - first_insert_cycle + 1;
    checks++;
    if (span > f.n + COUNT_LATENCY)
      fail($sformatf("count pass of %0d points took %0d cycles, limit %0d", f.n, span,
                     f.n + COUNT_LATENCY));
    $display("[%0d] count pass of %0d points: %0d cycles from first insert to last slot beat",
             cycle, f.n, span);
  endtask

  // Slot map holds ranks when the walk starts
  bit check_ranks_now = 1'b0;
  frame_t cur;

  always @(posedge i_clk) begin
    if (i_rst_n && walk_start && check_ranks_now) begin
      for (int i = 0; i < int'(cur.n); i++) begin
        checks++;
        if (mem_word(cur.aux + 4 * i) != exp_rank[i])
          fail($sformatf(
               "rank of point %0d is %0d, expected %0d", i, mem_word(cur.aux + 4 * i), exp_rank[i]
               ));
      end
    end
  end

  task automatic check_outputs(frame_t f);
    bit expected[longint unsigned];
    for (int i = 0; i < int'(f.n); i++) begin
      voxel_key_t  key;
      int unsigned slot;
      addr_t       rec;
      key  = key_of(i, f.edge_exp);
      slot = 8 * vox_base[key] + exp_rank[i];
      checks += 2;
      if (mem_word(f.aux + 4 * i) != slot)
        fail($sformatf("slot of point %0d is %0d, expected %0d", i, mem_word(f.aux + 4 * i), slot));
      rec = f.coord + 8 * slot;
      if ({mem_byte(
              rec + 1
          ), mem_byte(
              rec
          )} != px[i] || {mem_byte(
              rec + 3
          ), mem_byte(
              rec + 2
          )} != py[i] || {mem_byte(
              rec + 5
          ), mem_byte(
              rec + 4
          )} != pz[i] || {mem_byte(
              rec + 7
          ), mem_byte(
              rec + 6
          )} != 16'(i))
        fail($sformatf("coordinate record of point %0d at slot %0d is wrong", i, slot));
      for (int b = 0; b < 8; b++) expected[longint'(rec)+b] = 1'b1;
      for (int b = 0; b < 4; b++) expected[longint'(f.aux)+4*i+b] = 1'b1;
    end
    foreach (written[a]) begin
      if (!expected.exists(a)) begin
        fail($sformatf("stray write at %h", a));
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------- sequence
  task automatic wait_quiet();
    int unsigned guard;
    guard = 0;
    while ((rd_q[0].size() != 0 || rd_q[1].size() != 0 || slot_pending || slot_q.size() != 0 ||
            crd_q.size() != 0) && guard < 10000) begin
      @(posedge i_clk);
      guard++;
    end
    if (guard >= 10000) fail("memory did not go quiet");
    repeat (4) @(posedge i_clk);
  endtask

  task automatic start_job(frame_t f);
    cur = f;
    slot_bursts = 0;
    crd_bursts = 0;
    load_frame(f);
    count_ranks(f);
    pool_pages     = f.pool;
    place_reads_ok = 1'b0;
    cfg            = '0;
    cfg.opcode     = OP_BUILD;
    cfg.count      = 16'(f.n);
    cfg.edge_exp   = EDGE_W'(f.edge_exp);
    cfg.src_addr   = f.src;
    cfg.aux_addr   = f.aux;
    cfg.coord_addr = f.coord;
    cfg.pool_pages = PAGE_W'(f.pool);
    @(posedge i_clk);
    start <= 1'b1;
    @(posedge i_clk);
    start <= 1'b0;
  endtask

  // Returns 0 on done, else the error code
  task automatic run_job(frame_t f, output int unsigned result);
    int unsigned waited;
    check_ranks_now = 1'b1;
    start_job(f);
    waited = 0;
    result = 'hFF;
    while (waited < JOB_CYCLES) begin
      @(posedge i_clk);
      waited++;
      if (done) begin
        checks++;
        if (slot_req_valid || slot_beat_valid || crd_req_valid || crd_beat_valid)
          fail("done while writes wait");
        result = 0;
        break;
      end
      if (err_valid) begin
        result = err_code;
        break;
      end
    end
    if (waited >= JOB_CYCLES) fail($sformatf("watchdog: job of %0d points did not finish", f.n));
    check_ranks_now = 1'b0;
  endtask

  task automatic flush_unit();
    @(posedge i_clk);
    flush <= 1'b1;
    repeat (3) @(posedge i_clk);
    flush <= 1'b0;
    wait_quiet();
  endtask

  function automatic frame_t make_frame(int unsigned n, int unsigned edge_exp, int unsigned range);
    frame_t f;
    f.n = n;
    f.edge_exp = edge_exp;
    f.range = range;
    f.src = SRC_REGION + 32 * ($urandom % 4096);
    f.aux = AUX_REGION + 32 * ($urandom % 4096);
    f.coord = COORD_REGION + 64 * ($urandom % 4096);
    f.pool = 65535;
    return f;
  endfunction

  task automatic expect_done(string name, frame_t f);
    int unsigned result;
    int unsigned errors_at_start;
    errors_at_start = errors;
    run_job(f, result);
    if (result != 0) begin
      fail($sformatf("%s: job ended with code %0d", name, result));
    end else begin
      wait_quiet();
      check_outputs(f);
    end
    $display(
        "[%0d] %s: %0d points, %0d voxels, %0d slot bursts, %0d coordinate writes, count pass %0d cycles, placement %0d cycles, %s",
        cycle, name, f.n, vox_order.size(), slot_bursts, crd_bursts, walk_start_cycle - start_cycle,
        done_cycle - walk_done_cycle, errors == errors_at_start ? "pass" : "FAIL");
    slot_bursts = 0;
    crd_bursts  = 0;
  endtask

  task automatic expect_error(string name, frame_t f, error_e code);
    int unsigned result;
    int unsigned errors_at_start;
    errors_at_start = errors;
    run_job(f, result);
    checks++;
    if (result != int'(code)) fail($sformatf("%s: result %0d, expected %0d", name, result, code));
    repeat (20) @(posedge i_clk);
    checks++;
    if (err_valid || done || walk_start || rk_req_valid || (hash_req_valid && hash_req.op == HOP_PLACE))
      fail($sformatf("%s: unit still active after the error", name));
    flush_unit();
    $display("[%0d] %s: code %0d, %s", cycle, name, result,
             errors == errors_at_start ? "pass" : "FAIL");
  endtask

  initial begin
    int unsigned seed;
    frame_t f;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ty_build: seed %0d", seed);
    cfg = '0;
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (2) @(posedge i_clk);

    // Small random frames
    expect_done("small", make_frame(37, 2, 20));
    expect_done("one point", make_frame(1, 0, 5));
    expect_done("six points", make_frame(6, 1, 8));
    expect_done("thirteen points", make_frame(13, 3, 30));
    expect_done("empty frame", make_frame(0, 2, 10));

    // Arrays that straddle 4 KiB boundaries
    f = make_frame(700, 3, 60);
    f.src = SRC_REGION + 4096 - 96;
    f.aux = AUX_REGION + 4096 - 32;
    expect_done("4 KiB crossing", f);

    // Dense voxels over many pages
    expect_done("dense", make_frame(1500, 6, 200));

    // Full speed, then heavy backpressure
    rd_ready_pct = 100;
    rd_beat_pct = 100;
    rd_lat_max = 4;
    wr_ready_pct = 100;
    hash_ready_pct = 100;
    hash_rsp_pct = 100;
    f = make_frame(2000, 2, 300);
    expect_done("full rate", f);
    check_count_rate(f);
    rd_ready_pct = 30;
    rd_beat_pct = 40;
    rd_lat_max = 80;
    wr_ready_pct = 30;
    hash_ready_pct = 40;
    hash_rsp_pct = 50;
    expect_done("backpressure", make_frame(301, 1, 40));
    rd_ready_pct = 70;
    rd_beat_pct = 80;
    rd_lat_max = 30;
    wr_ready_pct = 70;
    hash_ready_pct = 80;
    hash_rsp_pct = 85;

    // Table full from the stand-in
    table_limit = 5;
    expect_error("table full", make_frame(200, 1, 100), ERR_TABLE_FULL);
    table_limit = 1 << 30;

    // The full flag of the failed build is still up when the next build starts
    if (!hash_full) fail("stand-in dropped its full flag before the next build");
    full_linger = 4;
    expect_done("build after table full", make_frame(150, 2, 60));
    full_linger = 0;

    // Pool full: more pages than the pool
    f = make_frame(300, 2, 100);
    f.pool = 3;
    expect_error("pool full", f, ERR_POOL_FULL);

    // Flush in the middle of each pass, then a clean job
    for (int cut = 0; cut < 3; cut++) begin
      int unsigned wait_cycles;
      start_job(make_frame(400, 2, 50));
      wait_cycles = 50 + 400 * cut;
      repeat (wait_cycles) @(posedge i_clk);
      flush_unit();
      expect_done($sformatf("after flush at %0d", wait_cycles), make_frame(90, 2, 30));
    end

    // Reset in mid-traffic, then a job in the first cycle after it
    start_job(make_frame(500, 2, 50));
    repeat (300) @(posedge i_clk);
    i_rst_n <= 1'b0;
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
    expect_done("after reset", make_frame(77, 1, 25));

    // Random frames
    for (int job = 0; job < 4; job++) begin
      expect_done($sformatf("random %0d", job), make_frame(
                  1 + $urandom % 900, $urandom % 6, 1 + $urandom % 400));
    end

    if (errors != 0) $error("tb_ty_build: FAIL, %0d errors in %0d checks", errors, checks);
    else $display("tb_ty_build: PASS, %0d checks", checks);
    $finish;
  end

  // Cycle watchdog for the whole run
  initial begin
    repeat (3000000) @(posedge i_clk);
    $error("tb_ty_build: watchdog expired");
    $finish;
  end

  // Outputs stay low in reset
  a_reset_quiet :
  assert property (@(posedge i_clk) disable iff (cycle < 2) !i_rst_n && $past(
      !i_rst_n
  ) |-> !pt_req_valid && !rk_req_valid && !slot_req_valid && !slot_beat_valid && !crd_req_valid &&
      !crd_beat_valid && !hash_req_valid);

endmodule
