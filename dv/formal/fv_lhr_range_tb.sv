// Ranging order harness under random traffic

module fv_lhr_range_tb;

  import ty_lhr_pkg::*;

  localparam int unsigned CYCLES = 40000;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 stop;
  logic                 halted;
  logic                 meta_valid;
  col_meta_t            meta;
  logic [LANES-1:0]     ret_valid;
  ret_t [LANES-1:0]     ret;
  logic                 rec_ready;
  logic                 pick_column;
  logic                 pick_return;
  logic [CHANNEL_W-1:0] pick_channel;
  int unsigned          seed;
  int unsigned          phase;
  int unsigned          left[LANES];
  int unsigned          columns;

  always #1 clk = !clk;

  fv_lhr_range u_h (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_stop        (stop),
    .i_halted      (halted),
    .i_meta_valid  (meta_valid),
    .i_meta        (meta),
    .i_ret_valid   (ret_valid),
    .i_ret         (ret),
    .i_rec_ready   (rec_ready),
    .i_pick_column (pick_column),
    .i_pick_return (pick_return),
    .i_pick_channel(pick_channel)
  );

  // A return with a peak the divider accepts: f[b-1] < f[b] and f[b+1] <= f[b]
  function automatic ret_t new_return(int unsigned rank);
    ret_t value;
    value          = '0;
    value.channel  = LANE_CH_W'($urandom);
    value.rank     = RETURNS_W'(rank);
    value.bin      = BIN_W'($urandom);
    value.f_peak   = FILT_W'(1 + $urandom % 200000);
    value.f_prev   = FILT_W'($urandom % value.f_peak);
    value.f_next   = FILT_W'($urandom % (value.f_peak + 1));
    value.count    = COUNT_W'($urandom);
    return value;
  endfunction

  // Drive legal traffic after each edge: each lane gives up to four returns a column and then
  // its end mark, held while they wait, metadata held likewise, and random writer stalls,
  // halts and rare stops
  always @(posedge clk) begin
    phase = ($time / 4000) % 3;
    stop <= 1'b0;
    if (!rst_n) begin
      meta_valid <= 1'b0;
      ret_valid  <= '0;
      halted     <= 1'b0;
      for (int l = 0; l < LANES; l++) left[l] = $urandom % 5;
    end else if (stop) begin
      // Hold everything through the cycle after a stop
    end else if (($urandom % 5000) == 0) begin
      // Stop at random, with whatever waits at either end
      stop <= 1'b1;
    end else begin
      if (!stop && meta_valid && !u_h.meta_ready) begin
        meta_valid <= 1'b1;
      end else begin
        meta_valid <= ($urandom % 30) == 0;
        meta       <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                       $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        if (meta_valid && u_h.meta_ready) columns = columns + 1;
      end
      for (int l = 0; l < LANES; l++) begin
        if (!stop && ret_valid[l] && !u_h.ret_ready[l]) begin
          ret_valid[l] <= 1'b1;
        end else begin
          if (ret_valid[l] && u_h.ret_ready[l]) begin
            if (ret[l].end_mark) left[l] = $urandom % 5;
            else left[l] = left[l] - 1;
          end
          ret_valid[l] <= ($urandom % 3) == 0;
          if (left[l] == 0) begin
            ret[l]          <= '0;
            ret[l].end_mark <= 1'b1;
          end else begin
            ret[l] <= new_return(4 - left[l]);
          end
        end
      end
      rec_ready <= ($urandom % 4) < ((phase == 1) ? 1 : 3);
      halted    <= ($urandom % 200) == 0 || (halted && ($urandom % 10) != 0);
    end
    pick_column <= ($urandom % 3) == 0;
    pick_return <= ($urandom % 3) == 0;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    {stop, halted, meta_valid, rec_ready, pick_column, pick_return} = '0;
    ret_valid    = '0;
    ret          = '0;
    meta         = '0;
    pick_channel = CHANNEL_W'($urandom);
    columns      = 0;

    // Reset, run, reset in mid-traffic, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_lhr_range_tb: traffic for %0d cycles, channel %0d tracked", CYCLES, pick_channel);
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_lhr_range_tb: reset in mid-traffic, %0d columns taken", columns);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("fv_lhr_range_tb: %0d columns taken", columns);
    if (columns == 0) $error("fv_lhr_range_tb: no column was taken");
    $display("fv_lhr_range_tb: PASSED");
    $finish;
  end

endmodule
