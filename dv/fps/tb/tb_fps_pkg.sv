// Tychy-FPS testbench shared state

// verilator coverage_off
package tb_fps_pkg;

  typedef logic [127:0] beat_t;

  // Run state
  longint unsigned cycle;
  string           out_dir = ".";
  int              log_fd;
  int              regs_fd;
  int              writes_fd;
  int              bursts_fd;
  int              events_fd;
  bit              failed;
  bit              done;
  bit              in_reset;
  int unsigned     job_index;

  // Memory image, one 16-byte beat an entry, keyed by address / 16
  beat_t           image[longint unsigned];

  // Memory behaviour, from plusargs
  int unsigned     lat_min = 1;
  int unsigned     lat_max = 16;
  int unsigned     b_lat_min = 1;
  int unsigned     b_lat_max = 16;
  int unsigned     ar_bp;
  int unsigned     aw_bp;
  int unsigned     w_bp;
  int unsigned     r_gap;

  // Error plan of the current job: burst number, or number of a beat of the burst, or -1
  int              rd_err_burst = -1;
  int              wr_err_burst = -1;
  longint          rd_err_beat = -1;
  longint          wr_err_beat = -1;
  logic [1:0]      rd_err_resp = 2'b10;
  logic [1:0]      wr_err_resp = 2'b10;

  // Traffic of the current job, as the memory saw it
  int unsigned     rd_bursts;
  int unsigned     wr_bursts;
  longint unsigned rd_beats;
  longint unsigned wr_beats;
  longint unsigned rd_issued;
  longint unsigned wr_issued;
  int unsigned     rd_outstanding;
  int unsigned     wr_outstanding;
  bit              w_mid_burst;
  int unsigned     violations;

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
    regs_fd = open_out("regs.txt");
    writes_fd = open_out("writes.txt");
    bursts_fd = open_out("bursts.txt");
    events_fd = open_out("events.txt");
  endfunction

  function automatic void close_files();
    if (regs_fd != 0) $fclose(regs_fd);
    if (writes_fd != 0) $fclose(writes_fd);
    if (bursts_fd != 0) $fclose(bursts_fd);
    if (events_fd != 0) $fclose(events_fd);
    regs_fd = 0;
    writes_fd = 0;
    bursts_fd = 0;
    events_fd = 0;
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

  // Count a port rule broken by the block, then fail on it
  function automatic void violation(string reason);
    violations++;
    fail(reason);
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

  // Start the traffic counts and error plan of a job
  function automatic void job_begin(int unsigned index);
    job_index = index;
    rd_bursts = 0;
    wr_bursts = 0;
    rd_beats = 0;
    wr_beats = 0;
    rd_issued = 0;
    wr_issued = 0;
    rd_err_burst = -1;
    wr_err_burst = -1;
    rd_err_beat = -1;
    wr_err_beat = -1;
  endfunction

endpackage
