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
