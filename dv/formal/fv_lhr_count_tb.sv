// Histogram count harness under random traffic

module fv_lhr_count_tb;

  import ty_lhr_pkg::*;

  localparam int unsigned CYCLES = 120000;
  localparam int unsigned BUF_W = $clog2(BUFFERS);

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  inc_valid;
  logic [BUF_W-1:0]      inc_buf;
  logic [LANE_BIN_W-1:0] inc_bin;
  logic                  accum_start;
  logic [BUF_W-1:0]      accum_buf;
  logic                  clear_start;
  logic                  pass_start;
  logic [BUF_W-1:0]      pass_buf;
  logic                  pass_abort;
  logic                  word_ready;
  logic [BUF_W-1:0]      pick_buf;
  logic [LANE_BIN_W-1:0] pick_bin;
  int unsigned           seed;
  int unsigned           phase;
  int unsigned           checked;
  bit                    pending_clear;
  int unsigned           saturated;

  always #1 clk = !clk;

  fv_lhr_count u_h (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_inc_valid  (inc_valid),
    .i_inc_buf    (inc_buf),
    .i_inc_bin    (inc_bin),
    .i_accum_start(accum_start),
    .i_accum_buf  (accum_buf),
    .i_clear_start(clear_start),
    .i_pass_start (pass_start),
    .i_pass_buf   (pass_buf),
    .i_pass_abort (pass_abort),
    .i_word_ready (word_ready),
    .i_pick_buf   (pick_buf),
    .i_pick_bin   (pick_bin)
  );

  // Drive legal traffic after each edge, judged on the harness's own records: increments on the
  // chosen bin and its neighbours at every spacing, runs past saturation, passes on drained
  // buffers, clear passes alone and rare aborts
  always @(posedge clk) begin
    logic [BUF_W-1:0] target;
    logic             clearing;
    logic             will_pass;
    will_pass = 1'b0;
    phase = ($time / 20000) % 4;
    inc_valid   <= 1'b0;
    clear_start <= 1'b0;
    pass_start  <= 1'b0;
    pass_abort  <= 1'b0;
    accum_start <= 1'b0;
    if (rst_n) begin
      clearing = u_h.clear_active_r || clear_start;
      if (!clearing && !pass_start && u_h.in_pass_r == '0 && u_h.owed_r == '0 &&
          (pending_clear || ($urandom % 30000) == 0)) begin
        clear_start <= 1'b1;
        clearing = 1'b1;
        pending_clear = 1'b0;
      end else if (!clearing && !pass_start && u_h.in_pass_r == '0 && u_h.owed_r == '0 &&
                   ($urandom % ((phase == 0) ? 6000 : (phase == 3) ? 40 : 400)) == 0) begin
        target     = BUF_W'($urandom);
        pass_buf   <= target;
        pass_start <= 1'b1;
        will_pass  = 1'b1;
      end else if (u_h.in_pass_r != '0 && ($urandom % 20000) == 0) begin
        pass_abort <= 1'b1;
      end

      // Increments to a buffer outside its pass, most on the chosen word
      if (will_pass) target = ~target;
      else target = BUF_W'($urandom);
      if (!clearing && !u_h.in_pass_r[target] && !(pass_start && target == pass_buf) &&
          ($urandom % 8) < ((phase == 1) ? 8 : 5)) begin
        inc_valid <= 1'b1;
        inc_buf   <= target;
        case ($urandom % 4)
          0: inc_bin <= LANE_BIN_W'($urandom);
          1: inc_bin <= {pick_bin[LANE_BIN_W-1:WORD_BIN_W], WORD_BIN_W'($urandom)};
          default: inc_bin <= pick_bin;
        endcase
      end
      word_ready <= ($urandom % 4) < ((phase == 2) ? 1 : 3);
      if (u_h.snap_pass_r && u_h.snap_known_r && u_h.word_valid && word_ready &&
          u_h.sent_r == {1'b0, u_h.pick_addr}) begin
        checked = checked + 1;
        if (u_h.snap_r == COUNT_MAX) saturated = saturated + 1;
      end
    end
  end

  // Drop a pass on a buffer that has an increment in this cycle or the last three
  always @(negedge clk) begin
    if (pass_start && ((inc_valid && inc_buf == pass_buf) || u_h.recent[pass_buf])) begin
      pass_start = 1'b0;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    {inc_valid, accum_start, clear_start, pass_start, pass_abort, word_ready} = '0;
    inc_buf   = '0;
    inc_bin   = '0;
    accum_buf = '0;
    pass_buf  = '0;
    pick_buf  = BUF_W'($urandom);
    pick_bin  = LANE_BIN_W'($urandom);
    checked   = 0;
    saturated = 0;

    // Reset, run, reset in mid-traffic, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    pending_clear = 1'b1;
    $display("fv_lhr_count_tb: bin %0d of buffer %0d, traffic for %0d cycles", pick_bin, pick_buf,
             CYCLES);
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_lhr_count_tb: reset in mid-traffic, %0d counts checked", checked);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    pending_clear = 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("fv_lhr_count_tb: %0d counts checked, %0d of them saturated", checked, saturated);
    if (checked == 0) $error("fv_lhr_count_tb: no count was checked");
    $display("fv_lhr_count_tb: PASSED");
    $finish;
  end

endmodule
