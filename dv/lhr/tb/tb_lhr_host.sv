// Tychy-LHR host and ring reader

// verilator coverage_off
module tb_lhr_host #(
  parameter int unsigned ADDR_W = 12,
  parameter int unsigned DATA_W = 32,
  parameter int unsigned EVT_DATA_W = 68
) (
  input  logic                  i_clk,
  output logic                  o_rst_n,

  output logic                  o_awvalid,
  input  logic                  i_awready,
  output logic [ADDR_W-1:0]     o_awaddr,
  output logic [2:0]            o_awprot,
  output logic                  o_wvalid,
  input  logic                  i_wready,
  output logic [DATA_W-1:0]     o_wdata,
  output logic [DATA_W/8-1:0]   o_wstrb,
  input  logic                  i_bvalid,
  output logic                  o_bready,
  input  logic [1:0]            i_bresp,
  output logic                  o_arvalid,
  input  logic                  i_arready,
  output logic [ADDR_W-1:0]     o_araddr,
  output logic [2:0]            o_arprot,
  input  logic                  i_rvalid,
  output logic                  o_rready,
  input  logic [DATA_W-1:0]     i_rdata,
  input  logic [1:0]            i_rresp,

  input  logic                  i_irq,

  // Beat placed on the event port in a chosen cycle of a register access
  output logic                  o_sync_valid,
  output logic [1:0]            o_sync_kind,
  output logic [EVT_DATA_W-1:0] o_sync_data,

  // Points at the ports that a reset can be aimed at
  input  logic                  i_column_next,
  input  logic                  i_port_aw,
  input  logic                  i_port_b
);

  import tb_lhr_pkg::*;
  import tb_text_pkg::*;

  localparam int unsigned RESPONSE_TIMEOUT = 2000;
  localparam logic [ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [ADDR_W-1:0] REG_ERR_INDEX = 12'h014;
  localparam logic [ADDR_W-1:0] REG_RING_WR = 12'h05C;
  localparam logic [ADDR_W-1:0] REG_RING_RD = 12'h060;
  localparam logic [ADDR_W-1:0] REG_COUNTERS = 12'h080;
  localparam int unsigned COUNTERS = 9;
  localparam logic [1:0] OKAY = 2'b00;
  localparam longint unsigned PROBE_WINDOW = 64;

  typedef enum int {
    SYNC_NONE = 0,
    SYNC_WRITE_TAKEN = 1,
    SYNC_BVALID = 2,
    SYNC_READ_TAKEN = 3,
    SYNC_NOW = 4
  } sync_e;

  string           counter_names[COUNTERS] = '{"EVT_TAKEN", "EVT_GATED", "EVT_LOST", "SHOTS",
                                               "COLUMNS", "DROPPED", "POINTS", "SAT_CHANNELS",
                                               "RING_WAIT"};
  string           script[$];
  int              script_line[$];
  longint unsigned max_cycles = 64'd3_000_000;
  int unsigned     reset_count;
  longint unsigned rng;
  bit              bus_busy;
  int unsigned     probes;
  int unsigned     clears;
  longint unsigned clear_shortest[2];
  longint unsigned clear_longest[2];

  // Ring reader
  bit              reader_on;
  bit              reader_paused;
  int unsigned     reader_gap = 16;
  int unsigned     reader_batch = 1 << 30;
  longint unsigned reader_next;
  longint unsigned ring_rd;
  longint unsigned ring_wr_seen;
  longint unsigned records_read;

  // Sync beat
  sync_e           sync_mode;
  logic [1:0]      sync_kind;
  logic [EVT_DATA_W-1:0] sync_data;
  int unsigned     sync_repeat;
  logic            write_taken;
  logic            b_first;
  logic            read_taken;

  // Register port
  logic reg_access;

  tb_axil_host #(
    .ADDR_W          (ADDR_W),
    .DATA_W          (DATA_W),
    .RESPONSE_TIMEOUT(RESPONSE_TIMEOUT),
    .RNG_SALT        (64'd1)
  ) u_axil (
    .i_clk        (i_clk),
    .i_rst_n      (o_rst_n),
    .i_cycle      (cycle),
    .o_awvalid    (o_awvalid),
    .i_awready    (i_awready),
    .o_awaddr     (o_awaddr),
    .o_awprot     (o_awprot),
    .o_wvalid     (o_wvalid),
    .i_wready     (i_wready),
    .o_wdata      (o_wdata),
    .o_wstrb      (o_wstrb),
    .i_bvalid     (i_bvalid),
    .o_bready     (o_bready),
    .i_bresp      (i_bresp),
    .o_arvalid    (o_arvalid),
    .i_arready    (i_arready),
    .o_araddr     (o_araddr),
    .o_arprot     (o_arprot),
    .i_rvalid     (i_rvalid),
    .o_rready     (o_rready),
    .i_rdata      (i_rdata),
    .i_rresp      (i_rresp),
    .o_write_taken(write_taken),
    .o_b_first    (b_first),
    .o_read_taken (read_taken),
    .o_access_open(reg_access)
  );

  initial begin
    o_rst_n = 1'b0;
    sync_mode = SYNC_NONE;
    sync_kind = '0;
    sync_data = '0;
    sync_repeat = 1;
    rng = tb_rand_pkg::rng_init(64'd7);
    void'($value$plusargs("max_cycles=%d", max_cycles));
  end

  // Sync beat
  always_comb begin
    o_sync_valid = 1'b0;
    case (sync_mode)
      SYNC_WRITE_TAKEN: o_sync_valid = write_taken;
      SYNC_BVALID: o_sync_valid = b_first;
      SYNC_READ_TAKEN: o_sync_valid = read_taken;
      SYNC_NOW:
        o_sync_valid = 1'b1;
      default: o_sync_valid = 1'b0;
    endcase
    o_sync_kind = sync_kind;
    o_sync_data = sync_data;
  end

  always @(posedge i_clk) begin
    if (o_sync_valid) begin
      event_line($sformatf("sync %0d %0d %0d %0d", run_index, sync_mode, sync_kind, cycle));
      if (sync_repeat > 1) sync_repeat <= sync_repeat - 1;
      else sync_mode <= SYNC_NONE;
    end
  end

  // Note a new RING_RD and the first ENABLE at the edge that takes the write
  always @(posedge i_clk) begin
    if (write_taken) begin
      if (o_awaddr == REG_RING_RD && o_wstrb == '1) unread_lo = ring_rd;
      if (o_awaddr == REG_CTRL && o_wstrb[0] && o_wdata[0]) enabled_since_reset = 1'b1;
    end
  end

  function automatic longint unsigned num(string text);
    longint unsigned value;
    void'(parse_num(text, value));
    return value;
  endfunction

  // Words each command takes, and which of them are not numbers
  function automatic string check_line(string words[$]);
    int args;
    int first_text;
    int last_text;
    first_text = 0;
    last_text = -1;
    case (words[0])
      "write":            args = 3;
      "write_strb":       args = 4;
      "read":             args = 4;
      "read_log":         begin args = 2; first_text = 1; last_text = 1; end
      "write_read":       args = 4;
      "poll":             args = 4;
      "wait":             args = 1;
      "wait_columns":     args = 2;
      "reset":            args = 1;
      "reset_beats":      args = 1;
      "reset_mid_burst":  args = 2;
      "reset_pick":       begin args = 4; first_text = 1; last_text = 1; end
      "wait_mid_burst":   args = 1;
      "run_begin":        args = 3;
      "sensor":           args = 1;
      "sensor_wait":      args = 1;
      "reader_start":     args = 2;
      "reader_pause":     args = 0;
      "reader_resume":    args = 0;
      "drain":            args = 1;
      "sync":             begin args = 3; first_text = 1; last_text = 1; end
      "mem_error":        begin args = 4; first_text = 1; last_text = 1; end
      "mem_hold":         args = 1;
      "mem_set":          begin args = 2; first_text = 1; last_text = 1; end
      "wait_outstanding": args = 2;
      "wait_error":       args = 1;
      "check_error":      args = 1;
      "counters":         begin args = 1; first_text = 1; last_text = 1; end
      "irq":              args = 1;
      "fixed":            args = 1;
      "irq_log":          begin args = 1; first_text = 1; last_text = 1; end
      "race_clear":       args = 1;
      "race_read":        begin args = 3; first_text = 3; last_text = 3; end
      "pub_probe":        args = 2;
      "meet":             args = 2;
      "clear_time":       begin args = 2; first_text = 1; last_text = 1; end
      "end":              args = 0;
      default: return $sformatf("unknown command '%s'", words[0]);
    endcase
    if (words.size() != args + 1) return $sformatf("'%s' takes %0d arguments", words[0], args);
    for (int i = 1; i <= args; i++) begin
      longint unsigned value;
      if (i >= first_text && i <= last_text) continue;
      if (words[0] == "sync" && i == 3) begin
        logic [79:0] data;
        if (!parse_hex(words[i], data)) return $sformatf("bad beat data '%s'", words[i]);
        continue;
      end
      if (!parse_num(words[i], value)) return $sformatf("bad number '%s'", words[i]);
    end
    if ((words[0] == "reset" || words[0] == "reset_beats") && num(words[1]) < 2) begin
      return "reset needs at least two cycles";
    end
    if (words[0] == "reset_pick" && !(words[1] inside {"column", "aw", "w_mid", "b", "reg", "any"})) begin
      return $sformatf("unknown reset point '%s'", words[1]);
    end
    if (words[0] == "reset_pick" && num(words[3]) < 2) return "reset needs at least two cycles";
    return "";
  endfunction

  function automatic void load_script(string path);
    int fd;
    string line;
    string words[$];
    string problem;
    int line_no;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read host script %s", path));
      return;
    end
    line_no = 0;
    while ($fgets(line, fd) != 0) begin
      line_no++;
      split_words(line, words);
      if (words.size() == 0) continue;
      problem = check_line(words);
      if (problem != "") begin
        $fclose(fd);
        fail($sformatf("%s line %0d: %s", path, line_no, problem));
        return;
      end
      script.push_back(line);
      script_line.push_back(line_no);
    end
    $fclose(fd);
    log_line($sformatf("HOST script %s, %0d commands", path, script.size()));
  endfunction

  // Register port, shared by the script and the reader
  task automatic bus_take();
    while (bus_busy) @(posedge i_clk);
    bus_busy = 1'b1;
  endtask

  task automatic bus_give(int unsigned generation);
    if (generation == reset_count) bus_busy = 1'b0;
  endtask

  // One register write and one read through the port. A write must be
  // answered in the cycle after it is taken.
  task automatic lite_write(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data,
                            logic [DATA_W/8-1:0] strb, output logic [1:0] resp,
                            output longint unsigned hs_cycle, output longint unsigned b_cycle,
                            output bit aborted);
    string problem;
    u_axil.write(addr, data, strb, resp, hs_cycle, b_cycle, aborted, problem);
    if (problem != "") fail(problem);
    if (!aborted && b_cycle != hs_cycle + 1) begin
      fail($sformatf("register port: bvalid of write %03h rose %0d cycles after it was taken",
                     addr, b_cycle - hs_cycle));
    end
  endtask

  task automatic lite_read(logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                           output logic [1:0] resp, output longint unsigned ar_cycle,
                           output bit aborted);
    string problem;
    u_axil.read(addr, data, resp, ar_cycle, aborted, problem);
    if (problem != "") fail(problem);
  endtask

  // Accesses that hold the port for their whole transaction
  task automatic reg_write(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data,
                           logic [DATA_W/8-1:0] strb, output logic [1:0] resp,
                           output bit aborted);
    int unsigned generation;
    longint unsigned hs_cycle;
    longint unsigned b_cycle;
    bus_take();
    generation = reset_count;
    lite_write(addr, data, strb, resp, hs_cycle, b_cycle, aborted);
    bus_give(generation);
    if (!aborted && regs_fd != 0) begin
      $fdisplay(regs_fd, "W %0d %03h %08h %01h %0d %0d %0d", run_index, addr, data, strb, resp,
                hs_cycle, b_cycle);
    end
  endtask

  task automatic reg_read(logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                          output logic [1:0] resp, output longint unsigned ar_cycle,
                          output bit aborted);
    int unsigned generation;
    bus_take();
    generation = reset_count;
    lite_read(addr, data, resp, ar_cycle, aborted);
    bus_give(generation);
  endtask

  // Extend a RING_WR read to the free-running index; it never moves back and never passes
  // the room
  function automatic longint unsigned ring_wr_read(logic [DATA_W-1:0] wr);
    longint unsigned wr_full;
    wr_full = ring_wr_seen + longint'(32'(wr - 32'(ring_wr_seen)));
    if (32'(wr - 32'(ring_wr_seen)) > 32'h8000_0000) begin
      fail($sformatf("reader: RING_WR moved back from %0d to %0d", ring_wr_seen, wr));
    end
    if (wr_full - ring_rd > (64'd1 << ring_bits)) begin
      fail($sformatf("reader: RING_WR %0d is more than the ring ahead of RING_RD %0d", wr_full,
                     ring_rd));
    end
    return wr_full;
  endfunction

  // Take published records from the memory image, in ring order
  task automatic collect(longint unsigned take, longint unsigned ar_cycle);
    for (longint unsigned i = 0; i < take; i++) begin
      longint unsigned slot;
      word_t low;
      word_t high;
      slot = ring_rd & slot_mask();
      if (!fresh.exists(slot)) begin
        fail($sformatf("reader: record %0d (slot %0d) published but not written by an OKAY burst",
                       ring_rd, slot));
        return;
      end
      low = image_read((ring_base >> 3) + 2 * slot);
      high = image_read((ring_base >> 3) + 2 * slot + 1);
      if (records_fd != 0) begin
        $fdisplay(records_fd, "R %0d %0d %0d %0d %016h %016h", run_index, ring_rd, ar_cycle,
                  fresh[slot], low, high);
      end
      fresh.delete(slot);
      ring_rd++;
      records_read++;
    end
  endtask

  // Ring reader: collect published records from the memory image, then give them back
  task automatic reader_poll(int unsigned batch, output bit progress);
    logic [DATA_W-1:0] wr;
    logic [DATA_W-1:0] ignored;
    logic [1:0] resp;
    longint unsigned ar_cycle;
    longint unsigned wr_full;
    longint unsigned take;
    bit aborted;
    int unsigned generation;
    progress = 1'b0;
    bus_take();
    generation = reset_count;
    lite_read(REG_RING_WR, wr, resp, ar_cycle, aborted);
    if (aborted) begin
      bus_give(generation);
      reader_on = 1'b0;
      return;
    end
    if (resp != OKAY) fail($sformatf("reader: RING_WR answered %s", u_axil.resp_name(resp)));

    wr_full = ring_wr_read(wr);
    if (wr_full != ring_wr_seen) progress = 1'b1;
    ring_wr_seen = wr_full;
    unread_hi = wr_full;

    // Collect up to a batch of records
    take = wr_full - ring_rd;
    if (take > batch) take = batch;
    collect(take, ar_cycle);

    // Give the slots back
    if (take != 0) begin
      longint unsigned hs_cycle;
      longint unsigned b_cycle;
      lite_write(REG_RING_RD, DATA_W'(ring_rd), '1, resp, hs_cycle, b_cycle, aborted);
      if (aborted) begin
        bus_give(generation);
        reader_on = 1'b0;
        return;
      end
      if (resp != OKAY) begin
        fail($sformatf("reader: RING_RD write answered %s", u_axil.resp_name(resp)));
      end
      progress = 1'b1;
    end
    bus_give(generation);
  endtask

  initial begin : reader
    bit progress;
    forever begin
      @(posedge i_clk);
      if (!reader_on || reader_paused || in_reset || cycle < reader_next) continue;
      reader_poll(reader_batch, progress);
      reader_next = cycle + reader_gap;
    end
  end

  // Reset for a number of cycles; return in the last one, so that the next
  // command drives its access in the first cycle after reset
  task automatic apply_reset(int unsigned cycles, bit with_beats = 1'b0, bit at_negedge = 1'b0);
    longint unsigned start;
    o_rst_n <= 1'b0;
    u_axil.reset_begin();
    sync_mode <= SYNC_NONE;
    sync_repeat <= 1;
    if (with_beats) begin
      // Four events in every reset cycle and in the first cycle after reset
      sync_mode <= SYNC_NOW;
      sync_repeat <= cycles + 1;
      sync_kind <= 2'd0;
      sync_data <= {4{17'h1_0000}};
    end
    start = at_negedge ? cycle : cycle + 1;
    in_reset = 1'b1;
    enabled_since_reset = 1'b0;
    reset_count++;
    reader_on = 1'b0;
    repeat (cycles) @(posedge i_clk);
    bus_busy = 1'b0;
    in_reset = 1'b0;
    o_rst_n <= 1'b1;
    u_axil.reset_end();
    ring_restart();
    event_line($sformatf("reset %0d %0d %0d", run_index, start, cycle + 1));
    log_line($sformatf("HOST reset in cycles %0d to %0d", start, cycle));
  endtask

  // Reset at a point of the run, no earlier than a delay drawn from the seed. The
  // point is looked for at the falling edge and reset is driven there, so the
  // block samples it at the end of the cycle in which the point holds.
  task automatic reset_pick(string kind, longint unsigned delay_max, int unsigned cycles,
                            longint unsigned limit, string where);
    longint unsigned start;
    longint unsigned delay;
    bit hit;
    bit reg_busy;
    delay = kind == "column" ? 0 : longint'(tb_rand_pkg::rand_range(rng, 0, int'(delay_max)));
    start = cycle;
    log_line($sformatf("HOST reset_pick %s from cycle %0d after %0d cycles", kind, start, delay));
    forever begin
      @(negedge i_clk);
      reg_busy = reg_access;
      case (kind)
        "column": hit = i_column_next;
        "aw":     hit = i_port_aw;
        "w_mid":  hit = w_mid_burst;
        "b":      hit = i_port_b;
        "reg":    hit = reg_busy;
        default:  hit = 1'b1;
      endcase
      if (cycle - start >= delay && hit) break;
      if (cycle - start > limit) begin
        fail($sformatf("%s: reset point %s not reached in %0d cycles", where, kind, limit));
        return;
      end
    end
    log_line($sformatf("HOST reset_pick %s in cycle %0d, register access %0d, %0d bursts open",
                       kind, cycle, reg_busy, outstanding));
    apply_reset(cycles, 1'b0, 1'b1);
  endtask

  // Wait for STATUS.BUSY to fall, then collect every published record
  task automatic drain(longint unsigned limit);
    longint unsigned start;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    longint unsigned ar_cycle;
    bit aborted;
    bit progress;
    start = cycle;
    forever begin
      reg_read(REG_STATUS, data, resp, ar_cycle, aborted);
      if (aborted) return;
      if (!data[0]) break;
      if (cycle - start > limit) begin
        fail($sformatf("drain: STATUS.BUSY still set after %0d cycles", limit));
        return;
      end
      repeat (8) @(posedge i_clk);
    end
    reader_on = 1'b0;
    do begin
      reader_poll(1 << 30, progress);
    end while (progress);
    log_line($sformatf("HOST drained at cycle %0d, %0d records read", cycle, records_read));
  endtask

  // A beat of four events placed on the port in the next cycle, then a
  // register access presented a given number of cycles after it
  task automatic race(int unsigned distance, bit is_write, logic [ADDR_W-1:0] addr,
                      string tag);
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    longint unsigned hs_cycle;
    longint unsigned b_cycle;
    longint unsigned beat_cycle;
    bit aborted;
    bus_take();
    sync_kind <= 2'd0;
    sync_data <= {4{17'h1_0000}};
    sync_mode <= SYNC_NOW;
    beat_cycle = cycle + 1;
    repeat (distance) @(posedge i_clk);
    u_axil.set_fixed(1'b1);
    if (is_write) begin
      lite_write(addr, 32'h2, '1, resp, hs_cycle, b_cycle, aborted);
    end else begin
      lite_read(addr, data, resp, hs_cycle, aborted);
    end
    u_axil.set_fixed(1'b0);
    bus_give(reset_count);
    if (!aborted && regs_fd != 0) begin
      $fdisplay(regs_fd, "X %0d %s %03h %08h %0d %0d %0d", run_index, tag, addr,
                is_write ? 32'h2 : data, resp, beat_cycle, hs_cycle);
    end
  endtask

  // Wait until the memory holds a whole burst whose response is due
  task automatic wait_held(longint unsigned limit, string where, output bit ok);
    longint unsigned start;
    start = cycle;
    ok = 1'b1;
    while (!held_ready) begin
      @(posedge i_clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: no held response in %0d cycles", where, limit));
        ok = 1'b0;
        return;
      end
    end
  endtask

  function automatic void log_probe(string tag, longint unsigned at, logic [DATA_W-1:0] data);
    if (regs_fd != 0) $fdisplay(regs_fd, "Q %0d %s %0d %08h", run_index, tag, at, data);
  endfunction

  // Release one held response, read RING_WR in the cycle a given number of cycles after it,
  // then back to back until it moves, to place the publication against the response
  task automatic pub_probe(int unsigned offset, longint unsigned limit, string where);
    string tag;
    logic [DATA_W-1:0] first;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    longint unsigned ar_cycle;
    longint unsigned release_cycle;
    bit aborted;
    bit ok;
    wait_held(limit, where, ok);
    if (!ok) return;
    tag = $sformatf("probe_%0d", probes++);
    bus_take();
    u_axil.set_fixed(1'b1);
    lite_read(REG_RING_WR, first, resp, ar_cycle, aborted);
    log_probe(tag, ar_cycle, first);
    release_cycle = cycle + 3;
    b_release_at = release_cycle;
    log_probe({tag, "_release"}, release_cycle, '0);
    while (cycle + 1 < release_cycle + offset) @(posedge i_clk);
    data = first;
    while (!aborted && data == first && cycle < release_cycle + PROBE_WINDOW) begin
      lite_read(REG_RING_WR, data, resp, ar_cycle, aborted);
      log_probe(tag, ar_cycle, data);
    end
    b_release_at = 0;
    u_axil.set_fixed(1'b0);
    bus_give(reset_count);
    if (!aborted && data == first) begin
      fail($sformatf("%s: RING_WR still %0d %0d cycles after the response", where, first,
                     PROBE_WINDOW));
    end
  endtask

  // A RING_RD write presented in a set cycle, with one held response released a given
  // number of cycles before it, then RING_RD and RING_WR read back
  task automatic meet(int delay, longint unsigned limit, string where);
    logic [DATA_W-1:0] wr;
    logic [DATA_W-1:0] rd_after;
    logic [DATA_W-1:0] wr_after;
    logic [1:0] resp;
    logic [1:0] read_resp;
    longint unsigned ar_cycle;
    longint unsigned wr_full;
    longint unsigned target;
    longint unsigned hs_cycle;
    longint unsigned b_cycle;
    bit aborted;
    bit ok;
    wait_held(limit, where, ok);
    if (!ok) return;
    bus_take();
    u_axil.set_fixed(1'b1);

    // Collect what is published, and leave RING_RD to the write under test
    lite_read(REG_RING_WR, wr, resp, ar_cycle, aborted);
    wr_full = ring_wr_read(wr);
    ring_wr_seen = wr_full;
    unread_hi = wr_full;
    collect(wr_full - ring_rd, ar_cycle);

    // Present the write in cycle target and release the response in cycle target - delay
    target = cycle + 3 + (delay > 0 ? delay : 0);
    b_release_at = target - delay;
    while (cycle + 1 < target) @(posedge i_clk);
    lite_write(REG_RING_RD, DATA_W'(ring_rd), '1, resp, hs_cycle, b_cycle, aborted);
    if (!aborted && resp != OKAY) fail($sformatf("%s: RING_RD write answered %s", where,
                                                 u_axil.resp_name(resp)));
    if (!aborted) lite_read(REG_RING_RD, rd_after, read_resp, ar_cycle, aborted);
    if (!aborted) lite_read(REG_RING_WR, wr_after, read_resp, ar_cycle, aborted);
    if (!aborted && regs_fd != 0) begin
      $fdisplay(regs_fd, "M %0d %0d %0d %0d %0d %0d %0d %0d %0d", run_index, delay, target,
                hs_cycle, target - delay, ring_rd, rd_after, wr_full, wr_after);
    end
    b_release_at = 0;
    u_axil.set_fixed(1'b0);
    bus_give(reset_count);
  endtask

  // Set ENABLE, or reset, and read STATUS back to back until CLEARING falls. Once earlier
  // passes have bounded the length, the first read goes to the shortest length still open.
  task automatic clear_time(bit by_reset, longint unsigned limit, string where);
    string tag;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    longint unsigned ar_cycle;
    longint unsigned start;
    longint unsigned hs_cycle;
    longint unsigned b_cycle;
    longint unsigned shortest;
    longint unsigned longest;
    bit aborted;
    if (by_reset) tag = $sformatf("clear_reset_%0d", clears++);
    else tag = $sformatf("clear_enable_%0d", clears++);
    if (by_reset) begin
      apply_reset(2);
      start = cycle + 1;
      bus_take();
    end else begin
      bus_take();
      u_axil.set_fixed(1'b1);
      lite_write(REG_CTRL, 32'h1, '1, resp, hs_cycle, b_cycle, aborted);
      if (!aborted && resp != OKAY) fail($sformatf("%s: ENABLE write answered %s", where,
                                                   u_axil.resp_name(resp)));
      start = hs_cycle + 1;
    end
    log_probe({tag, "_start"}, start, '0);
    u_axil.set_fixed(1'b1);
    shortest = clear_shortest[by_reset];
    longest = clear_longest[by_reset];
    if (longest != 0 && shortest < longest) begin
      while (cycle + 1 < start + shortest) @(posedge i_clk);
    end
    data = '1;
    aborted = 1'b0;
    while (!aborted && data[1] && cycle < start + limit) begin
      lite_read(REG_STATUS, data, resp, ar_cycle, aborted);
      log_probe(tag, ar_cycle, data);
      if (data[1] && ar_cycle - start + 1 > shortest) shortest = ar_cycle - start + 1;
      if (!data[1] && (longest == 0 || ar_cycle - start < longest)) longest = ar_cycle - start;
    end
    clear_shortest[by_reset] = shortest;
    clear_longest[by_reset] = longest;
    u_axil.set_fixed(1'b0);
    bus_give(reset_count);
    if (!aborted && data[1]) fail($sformatf("%s: CLEARING still set %0d cycles after the start",
                                            where, limit));
  endtask

  // Execute the script
  task automatic run_script();
    string words[$];
    for (int n = 0; n < script.size(); n++) begin
      logic [DATA_W-1:0] data;
      logic [1:0] resp;
      longint unsigned ar_cycle;
      longint unsigned start;
      bit aborted;
      string where;
      split_words(script[n], words);
      where = $sformatf("host.txt line %0d (%s)", script_line[n], words[0]);
      start = cycle;
      case (words[0])
        "write": begin
          reg_write(num(words[1]), num(words[2]), '1, resp, aborted);
          if (!aborted && resp != num(words[3])) begin
            fail($sformatf("%s: write %s of %s answered %s, expected %s", where, words[1],
                           words[2], u_axil.resp_name(resp), u_axil.resp_name(num(words[3]))));
          end
        end
        "write_strb": begin
          reg_write(num(words[1]), num(words[2]), num(words[3]), resp, aborted);
          if (!aborted && resp != num(words[4])) begin
            fail($sformatf("%s: write %s answered %s, expected %s", where, words[1],
                           u_axil.resp_name(resp), u_axil.resp_name(num(words[4]))));
          end
        end
        "read": begin
          reg_read(num(words[1]), data, resp, ar_cycle, aborted);
          if (!aborted && regs_fd != 0) begin
            $fdisplay(regs_fd, "R %0d %03h %08h %0d %0d", run_index, num(words[1]), data, resp,
                      ar_cycle);
          end
          if (!aborted && (resp != num(words[4]) || (data & num(words[3])) != num(words[2]))) begin
            fail($sformatf("%s: read %s gave %08h %s, expected %08h mask %08h %s", where,
                           words[1], data, u_axil.resp_name(resp), num(words[2]), num(words[3]),
                           u_axil.resp_name(num(words[4]))));
          end
        end
        "read_log": begin
          reg_read(num(words[2]), data, resp, ar_cycle, aborted);
          if (!aborted && regs_fd != 0) begin
            $fdisplay(regs_fd, "L %0d %s %03h %08h %0d %0d", run_index, words[1], num(words[2]),
                      data, resp, ar_cycle);
          end
        end
        "write_read": begin
          logic [DATA_W-1:0] read_data;
          logic [1:0] read_resp;
          longint unsigned hs_cycle;
          longint unsigned b_rise;
          longint unsigned read_cycle;
          longint unsigned probe_b_delay;
          bit write_done;
          bit read_done;
          string problems[$];
          int unsigned generation;
          bus_take();
          generation = reset_count;
          u_axil.write_beside_read(num(words[1]), num(words[2]), num(words[3]), resp, hs_cycle,
                                   b_rise, write_done, read_data, read_resp, read_cycle,
                                   read_done, probe_b_delay, aborted, problems);
          bus_give(generation);
          foreach (problems[i]) fail($sformatf("%s: %s", where, problems[i]));
          if (!aborted && read_data != num(words[4])) begin
            fail($sformatf("%s: read of %s beside a write gave %08h, expected %08h", where,
                           words[3], read_data, num(words[4])));
          end
          if (!aborted && (b_rise != hs_cycle + 1 || probe_b_delay != 1)) begin
            fail($sformatf("%s: bvalid rose %0d and %0d cycles after the two writes were taken",
                           where, b_rise - hs_cycle, probe_b_delay));
          end
          if (!aborted && (resp != OKAY || read_resp != OKAY)) begin
            fail($sformatf("%s: write answered %s, read %s", where, u_axil.resp_name(resp),
                           u_axil.resp_name(read_resp)));
          end
        end
        "poll": begin
          forever begin
            reg_read(num(words[1]), data, resp, ar_cycle, aborted);
            if (aborted || (data & num(words[3])) == num(words[2])) break;
            if (cycle - start > num(words[4])) begin
              fail($sformatf("%s: %s reads %08h after %0d cycles", where, words[1], data,
                             cycle - start));
              break;
            end
          end
        end
        "wait": repeat (num(words[1])) @(posedge i_clk);
        "wait_columns": begin
          while (sensor_columns < num(words[1])) begin
            @(posedge i_clk);
            if (cycle - start > num(words[2])) begin
              fail($sformatf("%s: %0d COLUMN beats after %0d cycles", where, sensor_columns,
                             cycle - start));
              break;
            end
          end
        end
        "reset": apply_reset(num(words[1]));
        "reset_beats": apply_reset(num(words[1]), 1'b1);
        "reset_pick": reset_pick(words[1], num(words[2]), num(words[3]), num(words[4]), where);
        "reset_mid_burst": begin
          while (!w_mid_burst) begin
            @(posedge i_clk);
            if (cycle - start > num(words[1])) begin
              fail($sformatf("%s: no burst in flight in %0d cycles", where, num(words[1])));
              break;
            end
          end
          apply_reset(num(words[2]));
        end
        "wait_mid_burst": begin
          while (!w_mid_burst) begin
            @(posedge i_clk);
            if (cycle - start > num(words[1])) begin
              fail($sformatf("%s: no burst in flight in %0d cycles", where, num(words[1])));
              break;
            end
          end
        end
        "run_begin": begin
          run_index = num(words[1]);
          ring_base = num(words[2]);
          ring_bits = num(words[3]);
          ring_rd = 0;
          ring_wr_seen = 0;
          ring_restart();
          event_line($sformatf("run_begin %0d %0d", run_index, cycle));
        end
        "sensor": begin
          sensor_columns = 0;
          sensor_request = num(words[1]);
        end
        "sensor_wait": begin
          @(posedge i_clk);
          while (sensor_busy || sensor_request >= 0) begin
            @(posedge i_clk);
            if (cycle - start > num(words[1])) begin
              fail($sformatf("%s: sensor still playing after %0d cycles", where, num(words[1])));
              break;
            end
          end
        end
        "reader_start": begin
          reader_gap = num(words[1]);
          reader_batch = num(words[2]);
          reader_paused = 1'b0;
          reader_next = cycle;
          reader_on = 1'b1;
        end
        "reader_pause": reader_paused = 1'b1;
        "reader_resume": reader_paused = 1'b0;
        "drain": drain(num(words[1]));
        "sync": begin
          logic [79:0] beat;
          void'(parse_hex(words[3], beat));
          case (words[1])
            "write_taken": sync_mode <= SYNC_WRITE_TAKEN;
            "bvalid":      sync_mode <= SYNC_BVALID;
            "read_taken":  sync_mode <= SYNC_READ_TAKEN;
            default: fail($sformatf("%s: unknown sync point '%s'", where, words[1]));
          endcase
          sync_kind <= 2'(num(words[2]));
          sync_data <= beat[EVT_DATA_W-1:0];
        end
        "mem_error": begin
          err_resp = 2'(num(words[3]));
          err_hold = num(words[4]) != 0;
          case (words[1])
            "burst":  err_burst = int'(num(words[2]));
            "column": err_column = int'(num(words[2]));
            "next":   err_next = 1'b1;
            default: fail($sformatf("%s: unknown error selector '%s'", where, words[1]));
          endcase
        end
        "mem_hold": b_hold = num(words[1]) != 0;
        "mem_set": begin
          case (words[1])
            "aw_bp":     aw_bp = num(words[2]);
            "w_bp":      w_bp = num(words[2]);
            "b_lat_min": b_lat_min = num(words[2]);
            "b_lat_max": b_lat_max = num(words[2]);
            default: fail($sformatf("%s: unknown memory setting '%s'", where, words[1]));
          endcase
        end
        "wait_outstanding": begin
          while (outstanding < num(words[1])) begin
            @(posedge i_clk);
            if (cycle - start > num(words[2])) begin
              fail($sformatf("%s: %0d bursts outstanding after %0d cycles", where, outstanding,
                             num(words[2])));
              break;
            end
          end
        end
        "wait_error": begin
          while (!error_seen) begin
            @(posedge i_clk);
            if (cycle - start > num(words[1])) begin
              fail($sformatf("%s: no error response in %0d cycles", where, num(words[1])));
              break;
            end
          end
        end
        "check_error": begin
          // Halted with the response and the write index of the first error
          reg_read(REG_STATUS, data, resp, ar_cycle, aborted);
          if (!aborted && (data[2] != 1'b1 || data[5:4] != 2'(num(words[1])))) begin
            fail($sformatf("%s: STATUS %08h, expected HALTED and ERR_RESP %0d", where, data,
                           num(words[1])));
          end
          reg_read(REG_ERR_INDEX, data, resp, ar_cycle, aborted);
          if (!aborted && longint'(data) != records_before_error) begin
            fail($sformatf("%s: ERR_INDEX %0d, but %0d records had an OKAY response first",
                           where, data, records_before_error));
          end
          if (!aborted && regs_fd != 0) begin
            $fdisplay(regs_fd, "L %0d ERR_INDEX %03h %08h %0d %0d", run_index, REG_ERR_INDEX,
                      data, resp, ar_cycle);
          end
          reg_read(REG_RING_WR, data, resp, ar_cycle, aborted);
          if (!aborted && longint'(data) != records_before_error) begin
            fail($sformatf("%s: RING_WR %0d after the error, expected %0d", where, data,
                           records_before_error));
          end
        end
        "counters": begin
          for (int c = 0; c < COUNTERS; c++) begin
            reg_read(REG_COUNTERS + ADDR_W'(4 * c), data, resp, ar_cycle, aborted);
            if (aborted) break;
            if (resp != OKAY) fail($sformatf("%s: %s answered %s", where, counter_names[c],
                                             u_axil.resp_name(resp)));
            if (regs_fd != 0) begin
              $fdisplay(regs_fd, "C %0d %s %s %0d %0d", run_index, words[1], counter_names[c],
                        data, ar_cycle);
            end
          end
        end
        "irq": begin
          if (i_irq !== num(words[1])) begin
            fail($sformatf("%s: o_irq is %b, expected %0d", where, i_irq, num(words[1])));
          end
        end
        "fixed": u_axil.set_fixed(num(words[1]) != 0);
        "irq_log": begin
          if (regs_fd != 0) begin
            $fdisplay(regs_fd, "L %0d %s 000 %08h 0 %0d", run_index, words[1], i_irq === 1'b1,
                      cycle);
          end
        end
        "race_clear": begin
          race(num(words[1]), 1'b1, REG_CTRL, $sformatf("clear_%0d", num(words[1])));
        end
        "race_read": race(num(words[1]), 1'b0, num(words[2]), words[3]);
        "pub_probe": pub_probe(num(words[1]), num(words[2]), where);
        "meet": meet(int'(num(words[1])), num(words[2]), where);
        "clear_time": begin
          if (words[1] != "enable" && words[1] != "reset") begin
            fail($sformatf("%s: clear_time takes enable or reset", where));
          end
          clear_time(words[1] == "reset", num(words[2]), where);
        end
        "end": begin
          log_line($sformatf("HOST script done at cycle %0d", cycle));
          pass();
        end
        default: fail($sformatf("%s: unknown command", where));
      endcase
    end
    fail("host script ended without 'end'");
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    open_files(dir);
    in_reset = 1'b1;
    reset_count++;
    load_script({dir, "/host.txt"});
    repeat (10) @(posedge i_clk);
    in_reset = 1'b0;
    o_rst_n <= 1'b1;
    u_axil.reset_end();
    event_line($sformatf("reset 0 0 %0d", cycle + 1));
    run_script();
  end

  // Watchdog
  always @(posedge i_clk) begin
    if (cycle >= max_cycles) fail($sformatf("watchdog: %0d cycles", max_cycles));
  end

endmodule
