// Tychy-FPS input reader harness under random traffic

module fv_fps_rd_tb;

  import ty_fps_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned OPEN_W = $clog2(AXI_OUTSTANDING + 1);

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  start;
  logic                  stop;
  logic [AXI_ADDR_W-1:0] addr;
  logic [   INDEX_W-1:0] count;
  logic                  stride16;
  logic                  arready;
  logic                  rvalid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  pair_ready;
  logic                  pick;
  logic                  running;
  logic                  slow;
  int unsigned           seed;
  int unsigned           jobs;
  int unsigned           stops;
  int unsigned           pairs;
  int unsigned           bursts;
  int unsigned           crossings;
  int unsigned           full_cycles;

  always #1 clk = !clk;

  fv_fps_rd u_h (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_start     (start && rst_n),
    .i_stop      (stop && rst_n),
    .i_addr      (addr),
    .i_count     (count),
    .i_stride16  (stride16),
    .i_arready   (arready),
    .i_rvalid    (rvalid && rst_n),
    .i_rdata     (rdata),
    .i_rresp     (rresp),
    .i_pair_ready(pair_ready),
    .i_pick      (pick)
  );

  // Drive legal traffic after each edge: jobs started while the reader is idle, a stop the cycle
  // after an error and now and then, a memory that answers the bursts it took, and a consumer
  // that stalls
  always @(posedge clk) begin
    logic              stopping;
    logic [OPEN_W-1:0] open_next;
    start    <= 1'b0;
    stopping = u_h.error || (stop && !u_h.idle);
    slow     = (($time / 5000) % 2) == 1;
    pick     <= ($urandom % 4) == 0;
    if (!rst_n) begin
      running <= 1'b0;
      stop    <= 1'b0;
      rvalid  <= 1'b0;
      arready <= 1'b0;
    end else begin
      if (running && !start && ($urandom % 3000) == 0) stopping = 1'b1;
      stop <= stopping;

      // Jobs
      if (!running && !start && !stopping && !stop && u_h.idle && ($urandom % 8) == 0) begin
        start    <= 1'b1;
        running  <= 1'b1;
        stride16 <= $urandom % 2;
        count    <= (($urandom % 8) == 0) ? INDEX_W'(1 + $urandom % 3000) :
                                             INDEX_W'(1 + $urandom % 200);
        addr     <= {$urandom, $urandom};
        addr[3:0] <= '0;
        if (($urandom % 2) == 0) addr[11:4] <= 8'hFF - 8'($urandom % 24);
        jobs++;
      end else if (running && stopping) begin
        running <= 1'b0;
        stops++;
      end else if (running && !start && u_h.idle) begin
        running <= 1'b0;
      end
      if (u_h.pair_valid && (pair_ready || stop)) pairs++;
      if (u_h.arvalid && arready && ((u_h.araddr[11:0] + {u_h.arlen, 4'd0}) >> 12) == 0 &&
          u_h.araddr[11:4] + u_h.arlen == 8'hFF) begin
        crossings++;
      end
      if (u_h.u_props.open_r == OPEN_W'(AXI_OUTSTANDING)) full_cycles++;

      // Memory
      arready <= ($urandom % 4) != 0;
      if (u_h.arvalid && arready) bursts++;
      open_next = u_h.u_props.open_r + OPEN_W'(u_h.arvalid && arready) -
                  OPEN_W'(rvalid && u_h.rlast);
      rvalid <= open_next != '0 && ($urandom % (slow ? 6 : 2)) == 0;
      rdata  <= {$urandom, $urandom, $urandom, $urandom};
      rresp  <= (($urandom % 3000) == 0) ? 2'b10 : AXI_RESP_OKAY;

      // Consumer
      pair_ready <= ($urandom % (slow ? 2 : 5)) != 0;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    {start, stop, arready, rvalid, pair_ready, pick, stride16} = '0;
    addr  = '0;
    count = '0;
    rdata = '0;
    rresp = AXI_RESP_OKAY;

    // Reset, run, reset in mid-traffic, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_fps_rd_tb: traffic for %0d cycles", CYCLES);
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_fps_rd_tb: reset in mid-traffic after %0d jobs and %0d pairs", jobs, pairs);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("fv_fps_rd_tb: %0d jobs, %0d stopped, %0d pairs, %0d bursts, %0d ending at 4 KiB, %0d cycles at 8 outstanding",
             jobs, stops, pairs, bursts, crossings, full_cycles);
    if (jobs < 50 || pairs < 5000 || bursts < 500 || stops < 4 || crossings < 20 ||
        full_cycles < 100) begin
      $error("fv_fps_rd_tb: too little traffic");
    end else begin
      $display("fv_fps_rd_tb: PASSED");
    end
    $finish;
  end

endmodule
