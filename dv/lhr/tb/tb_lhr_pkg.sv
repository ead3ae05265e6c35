// Tychy-LHR testbench shared state

// verilator coverage_off
package tb_lhr_pkg;

  typedef logic [63:0] word_t;

  // Run state
  longint unsigned cycle;
  string           out_dir = ".";
  int              log_fd;
  int              records_fd;
  int              regs_fd;
  int              events_fd;
  int              bursts_fd;
  bit              failed;
  bit              done;
  bit              in_reset;
  int unsigned     run_index;

  // Memory image, one 64-bit word an entry, keyed by address / 8
  word_t           image[longint unsigned];

  // Ring geometry of the current run, as the host programmed it
  longint unsigned ring_base;
  int unsigned     ring_bits = 8;

  // Slots written by a burst with an OKAY response and not yet collected, by slot mod 2^n,
  // with the cycle of that response
  longint unsigned fresh[longint unsigned];

  // Records published and not yet read: free-running [unread_lo, unread_hi)
  longint unsigned unread_lo;
  longint unsigned unread_hi;

  // Memory controls set by the host
  int              err_burst = -1;
  int              err_column = -1;
  bit              err_next;
  logic [1:0]      err_resp = 2'b10;
  bit              err_hold;
  bit              b_hold;
  longint unsigned b_release_at;
  int unsigned     aw_bp;
  int unsigned     w_bp;
  int unsigned     b_lat_min = 1;
  int unsigned     b_lat_max = 8;

  // Memory state seen by the host and reader
  int unsigned     outstanding;
  int unsigned     run_bursts;
  int unsigned     run_column_records;
  longint unsigned okay_records;
  bit              error_seen;
  longint unsigned records_before_error;
  bit              w_mid_burst;
  bit              held_ready;
  bit              enabled_since_reset;

  // Sensor state
  int              sensor_request = -1;
  bit              sensor_busy;
  int unsigned     sensor_columns;
  int unsigned     beat_runs;

  // Random numbers: each process keeps its own xorshift state drawn from the seed
  function automatic longint unsigned rng_init(longint unsigned salt);
    longint unsigned seed;
    longint unsigned state;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    state = (seed ^ (salt << 32)) * 64'hD134_2543_DE82_EF95 + 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    return state;
  endfunction

  function automatic longint unsigned rand64(ref longint unsigned state);
    longint unsigned x;
    x = state;
    x ^= x >> 12;
    x ^= x << 25;
    x ^= x >> 27;
    state = x;
    return x * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rand_range(ref longint unsigned state, input int unsigned lo,
                                             input int unsigned hi);
    longint unsigned span;
    if (hi <= lo) return lo;
    span = longint'(hi) - longint'(lo) + 1;
    return lo + int'((rand64(state) >> 16) % span);
  endfunction

  function automatic bit chance(ref longint unsigned state, input int unsigned percent);
    return rand_range(state, 0, 99) < percent;
  endfunction

  // Log and verdict
  function automatic void log_line(string text);
    $display("%s", text);
    if (log_fd != 0) begin
      $fdisplay(log_fd, "%s", text);
      $fflush(log_fd);
    end
  endfunction

  function automatic int open_out(string name);
    int fd;
    fd = $fopen({out_dir, "/", name}, "w");
    if (fd == 0) begin
      $display("SIM FAIL cannot write %s/%s", out_dir, name);
      $error("cannot write %s/%s", out_dir, name);
      $finish;
    end
    return fd;
  endfunction

  function automatic void open_files(string dir);
    out_dir = dir;
    log_fd = open_out("sim.log");
    records_fd = open_out("records.txt");
    regs_fd = open_out("regs.txt");
    events_fd = open_out("events.txt");
    bursts_fd = open_out("bursts.txt");
  endfunction

  function automatic void close_files();
    if (records_fd != 0) $fclose(records_fd);
    if (regs_fd != 0) $fclose(regs_fd);
    if (events_fd != 0) $fclose(events_fd);
    if (bursts_fd != 0) $fclose(bursts_fd);
    records_fd = 0;
    regs_fd = 0;
    events_fd = 0;
    bursts_fd = 0;
  endfunction

  function automatic void event_line(string text);
    if (events_fd != 0) $fdisplay(events_fd, "%s", text);
  endfunction

  // Log the first failure, then stop. The log is written before $error
  // because one simulator ends the run inside $error.
  function automatic void fail(string reason);
    if (failed || done) return;
    failed = 1'b1;
    close_files();
    log_line($sformatf("RESULT cycles %0d", cycle));
    log_line($sformatf("SIM FAIL cycle %0d: %s", cycle, reason));
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
    $error("%s", reason);
    $finish;
  endfunction

  function automatic void pass();
    if (failed || done) return;
    done = 1'b1;
    close_files();
    log_line($sformatf("RESULT cycles %0d", cycle));
    log_line("SIM PASS");
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
    $finish;
  endfunction

  // Text parsing
  function automatic bit is_space(byte c);
    return c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13;
  endfunction

  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return int'(c) - 48;
    if (c >= "a" && c <= "f") return int'(c) - 87;
    if (c >= "A" && c <= "F") return int'(c) - 55;
    return -1;
  endfunction

  // Split a line into words, dropping a '#' comment
  function automatic void split_words(string line, output string words[$]);
    int start;
    int stop;
    words = {};
    start = -1;
    stop = line.len();
    for (int i = 0; i < line.len(); i++) begin
      if (line.getc(i) == "#") begin
        stop = i;
        break;
      end
    end
    for (int i = 0; i <= stop; i++) begin
      if (i == stop || is_space(line.getc(i))) begin
        if (start >= 0) words.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  // Parse 0x-hex or decimal, with optional '_' separators
  function automatic bit parse_num(string text, output longint unsigned value);
    int start;
    bit hex;
    int digits;
    value = 0;
    hex = text.len() > 2 && text.getc(0) == "0" && (text.getc(1) == "x" || text.getc(1) == "X");
    start = hex ? 2 : 0;
    digits = 0;
    for (int i = start; i < text.len(); i++) begin
      byte c;
      int d;
      c = text.getc(i);
      if (c == "_") continue;
      d = hex_digit(c);
      if (d < 0 || (!hex && d > 9)) return 1'b0;
      if (hex && digits >= 16) return 1'b0;
      value = hex ? (value << 4) | longint'(d) : value * 10 + longint'(d);
      digits++;
    end
    return digits != 0;
  endfunction

  // Parse up to 20 hex digits without a prefix
  function automatic bit parse_hex(string text, output logic [79:0] value);
    value = '0;
    if (text.len() == 0 || text.len() > 20) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      int d;
      d = hex_digit(text.getc(i));
      if (d < 0) return 1'b0;
      value = (value << 4) | 80'(d);
    end
    return 1'b1;
  endfunction

  // Ring slots
  function automatic longint unsigned slot_mask();
    return (64'd1 << ring_bits) - 1;
  endfunction

  function automatic word_t image_read(longint unsigned word_index);
    if (image.exists(word_index)) return image[word_index];
    return '0;
  endfunction

  // Clear what a run leaves behind, at the start of the next run or at reset
  function automatic void ring_restart();
    fresh.delete();
    unread_lo = 0;
    unread_hi = 0;
    run_bursts = 0;
    run_column_records = 0;
    okay_records = 0;
    error_seen = 1'b0;
    records_before_error = 0;
  endfunction

endpackage
