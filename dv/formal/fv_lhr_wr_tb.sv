// Ring writer harness under random traffic

module fv_lhr_wr_tb;

  import ty_lhr_pkg::*;

  localparam int unsigned CYCLES = 40000;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           start;
  logic                           stop;
  logic                           halted;
  logic [AXI_ADDR_W-1:PAGE_SHIFT] ring_base;
  logic [RING_SIZE_W-1:0]         ring_size;
  logic [RING_INDEX_W-1:0]        rd_index;
  logic                           rec_valid;
  rec_t                           rec;
  logic                           awready;
  logic                           wready;
  logic                           bvalid;
  logic [1:0]                     bresp;
  logic                           pick;
  logic                           enabled;
  int unsigned                    seed;
  int unsigned                    phase;

  always #1 clk = !clk;

  fv_lhr_wr u_h (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_start    (start && rst_n),
    .i_stop     (stop && rst_n),
    .i_halted   (halted),
    .i_ring_base(ring_base),
    .i_ring_size(ring_size),
    .i_rd_index (rst_n ? rd_index : '0),
    .i_rec_valid(rec_valid),
    .i_rec      (rec),
    .i_awready  (awready),
    .i_wready   (wready),
    .i_bvalid   (bvalid && rst_n),
    .i_bresp    (bresp),
    .i_pick     (pick)
  );

  // Drive legal traffic after each edge: the control as the registers give it, records held
  // while they wait, a reader that moves up to the published index, and a memory that answers
  // only bursts whose beats are all written
  always @(posedge clk) begin
    logic [RING_INDEX_W-1:0] room;
    logic                    begin_run;
    begin_run = 1'b0;
    phase = ($time / 4000) % 3;
    start <= 1'b0;
    stop  <= 1'b0;
    if (!rst_n) begin
      enabled   <= 1'b0;
      halted    <= 1'b0;
      rd_index  <= '0;
      rec_valid <= 1'b0;
      bvalid    <= 1'b0;
    end else begin
      if (!enabled && !u_h.stat.busy && !start && ($urandom % 20) == 0) begin
        begin_run = 1'b1;
        start     <= 1'b1;
        enabled   <= 1'b1;
        halted    <= 1'b0;
        rd_index  <= '0;
        ring_size <= RING_SIZE_W'(RING_SIZE_MIN + ($urandom % 2) * ($urandom % 13));
        ring_base <= {$urandom, $urandom};
        if (($urandom % 4) == 0) ring_base <= '1;
      end else if (enabled && !start && ($urandom % 3000) == 0) begin
        stop    <= 1'b1;
        enabled <= 1'b0;
      end
      if (!begin_run && u_h.frozen_r && ($urandom % 8) == 0) halted <= 1'b1;

      // Reader
      if (!begin_run && !start && ($urandom % ((phase == 2) ? 200 : 4)) == 0) begin
        room = u_h.stat.wr_index - rd_index;
        rd_index <= rd_index + ((room == '0) ? '0 : RING_INDEX_W'($urandom % (room + 1)));
      end

      // Records
      if (stop || (rec_valid && !u_h.rec_ready && !stop)) begin
        rec_valid <= rec_valid && !stop;
      end else begin
        rec_valid  <= enabled && ($urandom % 4) < ((phase == 0) ? 3 : 1);
        rec.column <= ($urandom % 6) == 0;
        rec.data   <= {$urandom, $urandom, $urandom, $urandom};
      end

      // Memory
      awready <= ($urandom % 4) != 0;
      wready  <= ($urandom % 4) != 0;
      bvalid  <= 1'b0;
      if (!bvalid && u_h.w_done_r != '0 && ($urandom % 6) == 0) begin
        bvalid <= 1'b1;
        bresp  <= (($urandom % 300) == 0) ? RESP_SLVERR : RESP_OKAY;
      end else if (bvalid && u_h.w_done_r > 1 && ($urandom % 2) == 0) begin
        bvalid <= 1'b1;
        bresp  <= RESP_OKAY;
      end
    end
    pick <= ($urandom % 3) == 0;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    {start, stop, halted, rec_valid, awready, wready, bvalid, pick} = '0;
    ring_base = '0;
    ring_size = RING_SIZE_W'(RING_SIZE_MIN);
    rd_index  = '0;
    rec       = '0;
    bresp     = RESP_OKAY;

    // Reset, run, reset in mid-traffic, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_lhr_wr_tb: traffic for %0d cycles", CYCLES);
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_lhr_wr_tb: reset in mid-traffic, %0d records published", u_h.stat.wr_index);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("fv_lhr_wr_tb: %0d records published since the last start", u_h.stat.wr_index);
    $display("fv_lhr_wr_tb: PASSED");
    $finish;
  end

endmodule
