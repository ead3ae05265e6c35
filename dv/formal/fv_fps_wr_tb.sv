// Tychy-FPS record writer harness under random traffic

module fv_fps_wr_tb;

  import ty_fps_pkg::*;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned OPEN_W = $clog2(2 * AXI_OUTSTANDING + 1);

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  stop;
  logic [AXI_ADDR_W-1:0] vox_addr;
  logic [AXI_ADDR_W-1:0] smp_addr;
  logic                  start;
  logic                  vrec_valid;
  rec_t                  vrec;
  logic                  srec_valid;
  rec_t                  srec;
  logic                  awready;
  logic                  wready;
  logic                  bvalid;
  logic [           1:0] bresp;
  logic                  pick;
  int unsigned           seed;
  int unsigned           jobs;
  int unsigned           stops;
  int unsigned           records;
  int unsigned           bursts;
  int unsigned           full_cycles;
  int unsigned           vox_left;
  int unsigned           smp_left;
  int unsigned           b_delay;
  logic                  running;
  logic                  slow_b;
  int unsigned           longest;

  always #1 clk = !clk;

  fv_fps_wr u_h (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_stop      (stop && rst_n),
    .i_vox_addr  (vox_addr),
    .i_smp_addr  (smp_addr),
    .i_start     (start && rst_n),
    .i_vrec_valid(vrec_valid),
    .i_vrec      (vrec),
    .i_srec_valid(srec_valid),
    .i_srec      (srec),
    .i_awready   (awready),
    .i_wready    (wready),
    .i_bvalid    (bvalid && rst_n),
    .i_bresp     (bresp),
    .i_pick      (pick)
  );

  // Pick an array base, often a few records short of a 4 KiB boundary
  function automatic logic [AXI_ADDR_W-1:0] array_base();
    logic [AXI_ADDR_W-1:0] base;
    base = {$urandom, $urandom};
    base[3:0] = '0;
    if (($urandom % 2) == 0) base[11:4] = 8'hFF - 8'($urandom % 40);
    return base;
  endfunction

  // Drive legal traffic after each edge: jobs of voxel then sample records as the top level gives
  // them, a stop the cycle after an error response and now and then, and a memory that answers
  // only bursts whose last beat it took
  always @(posedge clk) begin
    logic stopping;
    start    <= 1'b0;
    stopping = u_h.error || (stop && !u_h.idle);
    slow_b   = (($time / 4000) % 2) == 1;
    pick     <= ($urandom % 4) == 0;
    if (!rst_n) begin
      running    <= 1'b0;
      stop       <= 1'b0;
      vrec_valid <= 1'b0;
      srec_valid <= 1'b0;
      bvalid     <= 1'b0;
`ifdef PROGRESS
      awready    <= 1'b1;
      wready     <= 1'b1;
`else
      awready    <= 1'b0;
      wready     <= 1'b0;
`endif
    end else begin
`ifdef PROGRESS
      stopping = 1'b0;
`else
      if (running && !start && ($urandom % 2000) == 0) stopping = 1'b1;
`endif
      stop <= stopping;

      // Jobs
      if (!running && !start && !stopping && !stop && u_h.idle && ($urandom % 10) == 0) begin
        start    <= 1'b1;
        running  <= 1'b1;
        vox_addr <= array_base();
        smp_addr <= array_base();
        vox_left = (($urandom % 3) == 0) ? 0 : 1 + ($urandom % 300);
        smp_left = (($urandom % 3) == 0) ? 0 : 1 + ($urandom % 70);
        if (vox_left == 0 && smp_left == 0) smp_left = 1 + ($urandom % 20);
        jobs++;
      end else if (running && stopping) begin
        running  <= 1'b0;
        vox_left = 0;
        smp_left = 0;
        stops++;
      end else if (running && vox_left == 0 && smp_left == 0 && u_h.idle) begin
        running <= 1'b0;
      end

      // Records, held while they wait
      if (u_h.vrec_taken) vox_left--;
      if (u_h.srec_taken) smp_left--;
      if (u_h.vrec_taken || u_h.srec_taken) records++;
      if (stopping || start) begin
        vrec_valid <= 1'b0;
        srec_valid <= 1'b0;
      end else if (!(vrec_valid && !u_h.vrec_ready) && !(srec_valid && !u_h.srec_ready)) begin
        vrec_valid <= 1'b0;
        srec_valid <= 1'b0;
        if (running && ($urandom % 4) != 0) begin
          if (vox_left != 0) begin
            vrec_valid <= 1'b1;
            vrec.data  <= {$urandom, $urandom, $urandom, $urandom};
            vrec.last  <= vox_left == 1;
          end else if (smp_left != 0) begin
            srec_valid <= 1'b1;
            srec.data  <= {$urandom, $urandom, $urandom, $urandom};
            srec.last  <= smp_left == 1;
          end
        end
      end
      if (u_h.u_props.open_r == OPEN_W'(AXI_OUTSTANDING)) full_cycles++;
`ifdef PROGRESS
      if (u_h.age_r > longest) longest = u_h.age_r;
`endif

      // Memory
`ifdef PROGRESS
      awready <= 1'b1;
      wready  <= 1'b1;
`else
      awready <= ($urandom % 4) != 0;
      wready  <= ($urandom % 5) != 0;
`endif
      if (awready && u_h.awvalid) bursts++;
      bvalid <= 1'b0;
      bresp  <= AXI_RESP_OKAY;
      if (u_h.u_props.b_owed_r + OPEN_W'(u_h.u_props.w_end) - OPEN_W'(bvalid && rst_n) != '0) begin
        if (b_delay == 0) begin
          bvalid  <= 1'b1;
          b_delay = $urandom % 4;
`ifndef PROGRESS
          if (($urandom % 400) == 0) bresp <= 2'b10;
          if (slow_b || ($urandom % 6) == 0) b_delay = 10 + $urandom % 60;
`endif
        end else begin
          b_delay--;
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    {stop, start, vrec_valid, srec_valid, awready, wready, bvalid, pick} = '0;
    vox_addr = '0;
    smp_addr = '0;
    vrec     = '0;
    srec     = '0;
    bresp    = AXI_RESP_OKAY;
    b_delay  = 0;
    longest  = 0;
    vox_left = 0;
    smp_left = 0;

    // Reset, run, reset in mid-traffic, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_fps_wr_tb: traffic for %0d cycles", CYCLES);
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_fps_wr_tb: reset in mid-traffic after %0d jobs and %0d records", jobs, records);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("fv_fps_wr_tb: %0d jobs, %0d stopped, %0d records, %0d bursts, %0d cycles at 8 outstanding",
             jobs, stops, records, bursts, full_cycles);
`ifdef PROGRESS
    $display("fv_fps_wr_tb: longest wait of a due record %0d cycles, bound %0d", longest, u_h.BOUND);
    if (jobs < 50 || records < 2000 || bursts < 200) begin
`else
    if (jobs < 50 || records < 2000 || bursts < 200 || stops < 4 || full_cycles < 100) begin
`endif
      $error("fv_fps_wr_tb: too little traffic");
    end else begin
      $display("fv_fps_wr_tb: PASSED");
    end
    $finish;
  end

endmodule
