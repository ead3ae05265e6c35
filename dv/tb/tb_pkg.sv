// Top-level testbench shared state

// verilator coverage_off
package tb_pkg;

  import tb_text_pkg::*;

  localparam int unsigned IDS = 32;
  localparam int unsigned BEAT_BYTES = 32;

  typedef logic [255:0] beat_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit              on_read;
    bit              on_write;
  } err_range_t;

  // Run state
  longint unsigned cycle;
  string           case_dir = ".";
  int              log_fd;
  bit              failed;
  bit              done;

  // Sparse memory, one entry a 32-byte beat, keyed by address / 32
  beat_t           mem[longint unsigned];
  err_range_t      err_ranges[$];

  // Write hold: after the given number of AWs of one ID, ready stays low
  bit              hold_armed;
  bit              hold_aw;
  bit              hold_w;
  int unsigned     hold_id;
  int unsigned     hold_after;
  int unsigned     hold_cycles;

  // Traffic counters
  longint unsigned rd_beats[IDS];
  longint unsigned rd_bursts[IDS];
  longint unsigned wr_beats[IDS];
  longint unsigned wr_bursts[IDS];
  longint unsigned wr_resps[IDS];
  longint unsigned rd_errors;
  longint unsigned wr_errors;
  longint unsigned dropped_rd_bursts;
  longint unsigned dropped_wr_bursts;

  // Log and verdict
  function automatic void log_line(string text);
    $display("%s", text);
    if (log_fd != 0) begin
      $fdisplay(log_fd, "%s", text);
      $fflush(log_fd);
    end
  endfunction

  function automatic void open_log(string dir);
    case_dir = dir;
    log_fd = $fopen({dir, "/sim.log"}, "w");
    if (log_fd == 0) begin
      $display("SIM FAIL cannot write %s/sim.log", dir);
      $error("cannot write %s/sim.log", dir);
      $finish;
    end
  endfunction

  function automatic void report_results();
    log_line($sformatf("RESULT cycles %0d", cycle));
    for (int id = 0; id < IDS; id++) begin
      if (rd_bursts[id] != 0 || rd_beats[id] != 0) begin
        log_line($sformatf("RESULT rd_bursts_id%0d %0d", id, rd_bursts[id]));
        log_line($sformatf("RESULT rd_beats_id%0d %0d", id, rd_beats[id]));
      end
    end
    for (int id = 0; id < IDS; id++) begin
      if (wr_bursts[id] != 0 || wr_beats[id] != 0 || wr_resps[id] != 0) begin
        log_line($sformatf("RESULT wr_bursts_id%0d %0d", id, wr_bursts[id]));
        log_line($sformatf("RESULT wr_beats_id%0d %0d", id, wr_beats[id]));
        log_line($sformatf("RESULT wr_resps_id%0d %0d", id, wr_resps[id]));
      end
    end
    log_line($sformatf("RESULT rd_bursts %0d", sum(rd_bursts)));
    log_line($sformatf("RESULT rd_beats %0d", sum(rd_beats)));
    log_line($sformatf("RESULT wr_bursts %0d", sum(wr_bursts)));
    log_line($sformatf("RESULT wr_beats %0d", sum(wr_beats)));
    log_line($sformatf("RESULT rd_error_beats %0d", rd_errors));
    log_line($sformatf("RESULT wr_error_bursts %0d", wr_errors));
    log_line($sformatf("RESULT dropped_rd_bursts %0d", dropped_rd_bursts));
    log_line($sformatf("RESULT dropped_wr_bursts %0d", dropped_wr_bursts));
  endfunction

  function automatic longint unsigned sum(longint unsigned counts[IDS]);
    longint unsigned total = 0;
    for (int id = 0; id < IDS; id++) total += counts[id];
    return total;
  endfunction

  // Log the first failure, then stop. The log is written before $error
  // because one simulator ends the run inside $error.
  function automatic void fail(string reason);
    if (failed || done) return;
    failed = 1'b1;
    report_results();
    log_line($sformatf("SIM FAIL %s", reason));
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
    $error("%s", reason);
    $finish;
  endfunction

  function automatic void pass();
    if (failed || done) return;
    done = 1'b1;
    report_results();
    log_line("SIM PASS");
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
    $finish;
  endfunction

  // Memory file: one beat a line, 10 address digits then 64 data digits
  function automatic void mem_load(string path);
    int fd;
    string line;
    string words[$];
    int line_no;
    beat_t addr;
    beat_t data;
    int beats;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read memory file %s", path));
      return;
    end
    line_no = 0;
    beats = 0;
    while ($fgets(line, fd) != 0) begin
      line_no++;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 2 || !parse_hex_fixed(words[0], 10, addr)
          || !parse_hex_fixed(words[1], 64, data) || addr[4:0] != 0) begin
        $fclose(fd);
        fail($sformatf("%s line %0d: not an aligned beat", path, line_no));
        return;
      end
      mem[longint'(addr[39:5])] = data;
      beats++;
    end
    $fclose(fd);
    $display("%s", $sformatf("MEM load %s %0d beats", path, beats));
  endfunction

  function automatic void mem_dump(longint unsigned lo, longint unsigned hi, string path);
    int fd;
    longint unsigned key;
    int beats;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write dump %s", path));
      return;
    end
    beats = 0;
    if (mem.first(key) != 0) begin
      do begin
        longint unsigned addr;
        addr = key << 5;
        if (addr >= lo && addr < hi) begin
          $fdisplay(fd, "%010h %064h", addr[39:0], mem[key]);
          beats++;
        end
      end while (mem.next(key) != 0);
    end
    $fclose(fd);
    $display("%s", $sformatf("MEM dump %s %0d beats", path, beats));
  endfunction

  function automatic beat_t mem_read(longint unsigned beat_index);
    if (mem.exists(beat_index)) return mem[beat_index];
    return '0;
  endfunction

  function automatic void mem_write(longint unsigned beat_index, beat_t data,
                                    logic [31:0] strb);
    beat_t word;
    word = mem_read(beat_index);
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (strb[b]) word[8*b+:8] = data[8*b+:8];
    end
    mem[beat_index] = word;
  endfunction

  // Error ranges: the newest range that holds an address decides
  function automatic bit set_error(longint unsigned lo, longint unsigned hi, string kind);
    err_range_t range;
    range.lo = lo;
    range.hi = hi;
    case (kind)
      "r":    begin range.on_read = 1'b1; range.on_write = 1'b0; end
      "w":    begin range.on_read = 1'b0; range.on_write = 1'b1; end
      "rw":   begin range.on_read = 1'b1; range.on_write = 1'b1; end
      "none": begin range.on_read = 1'b0; range.on_write = 1'b0; end
      default: return 1'b0;
    endcase
    err_ranges.push_front(range);
    return 1'b1;
  endfunction

  function automatic bit read_error(longint unsigned addr);
    foreach (err_ranges[i]) begin
      if (addr >= err_ranges[i].lo && addr < err_ranges[i].hi) return err_ranges[i].on_read;
    end
    return 1'b0;
  endfunction

  function automatic bit write_error(longint unsigned addr);
    foreach (err_ranges[i]) begin
      if (addr >= err_ranges[i].lo && addr < err_ranges[i].hi) return err_ranges[i].on_write;
    end
    return 1'b0;
  endfunction

endpackage
