// Buffer ownership harness under random traffic

module fv_lhr_own_tb;

  import ty_lhr_pkg::*;

  localparam int unsigned CYCLES = 60000;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   evt_valid;
  logic [1:0]             evt_kind;
  logic [EVT_DATA_W-1:0]  evt_data;
  logic [CHANNELS-1:0]    chan_enable;
  logic [TDC_W-1:0]       gate_start;
  logic [BIN_SHIFT_W-1:0] bin_shift;
  logic                   enable;
  logic                   start;
  logic                   stop;
  logic                   halted;
  logic                   meta_ready;
  logic [LANES-1:0]       word_ready;
  int unsigned            seed;
  int unsigned            phase;
  int unsigned            since_change;
  int unsigned            column_len;
  int unsigned            in_column;
  int unsigned            passes;

  always #1 clk = !clk;

  fv_lhr_own u_h (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_evt_valid  (evt_valid),
    .i_evt_kind   (evt_kind),
    .i_evt_data   (evt_data),
    .i_chan_enable(chan_enable),
    .i_gate_start (gate_start),
    .i_bin_shift  (bin_shift),
    .i_enable     (enable && rst_n),
    .i_start      (start && rst_n),
    .i_stop       (stop && rst_n),
    .i_halted     (halted && rst_n),
    .i_meta_ready (meta_ready),
    .i_word_ready (word_ready)
  );

  // Drive legal traffic after each edge: ENABLE written no more often than every two cycles,
  // set only while idle, the halt left only by a start, events on a few words with columns of
  // random length, and random readiness of the peak lanes
  always @(posedge clk) begin
    phase = ($time / 6000) % 3;
    start <= 1'b0;
    stop  <= 1'b0;
    if (!rst_n) begin
      enable       <= 1'b0;
      halted       <= 1'b0;
      since_change = 0;
      in_column    = 0;
    end else begin
      since_change = since_change + 1;
      if (!enable && since_change >= 2 && !u_h.busy_r && !u_h.busy && ($urandom % 50) == 0) begin
        enable       <= 1'b1;
        start        <= 1'b1;
        halted       <= 1'b0;
        since_change = 0;
      end else if (enable && since_change >= 2 && ($urandom % 4000) == 0) begin
        enable       <= 1'b0;
        stop         <= 1'b1;
        since_change = 0;
      end else if (!start && ($urandom % 20000) == 0) begin
        halted <= 1'b1;
      end

      // Columns of 1 to 200 beats, or long ones so that passes keep up
      in_column = in_column + 1;
      evt_valid <= ($urandom % 4) != 0;
      if (in_column >= column_len) begin
        evt_kind   <= EVT_COLUMN;
        in_column  = 0;
        column_len = (phase == 1) ? 1 + $urandom % 20 : 30 + $urandom % 200;
      end else begin
        evt_kind <= (($urandom % 10) == 0) ? EVT_SHOT : (($urandom % 40) == 0) ? EVT_RESERVED :
                    EVT_EVENTS;
      end
      for (int l = 0; l < LANES; l++) begin
        evt_data[l*SLOT_W+:SLOT_W] <= {1'b1, 2'($urandom), TDC_W'(gate_start + ($urandom % 40))};
      end

      meta_ready <= ($urandom % 3) != 0;
      for (int l = 0; l < LANES; l++) word_ready[l] <= ($urandom % 4) < ((phase == 2) ? 1 : 3);
      if (u_h.pass_start) passes = passes + 1;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    {evt_valid, enable, start, stop, halted, meta_ready} = '0;
    evt_kind    = EVT_EVENTS;
    evt_data    = '0;
    word_ready  = '0;
    chan_enable = CHANNELS'({$urandom} | 32'hF0F0);
    gate_start  = TDC_W'(100);
    bin_shift   = '0;
    column_len  = 50;
    passes      = 0;

    // Reset, run, reset in mid-traffic, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_lhr_own_tb: traffic for %0d cycles", CYCLES);
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_lhr_own_tb: reset in mid-traffic after %0d passes", passes);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("fv_lhr_own_tb: %0d passes in all", passes);
    if (passes == 0) $error("fv_lhr_own_tb: no process pass ran");
    $display("fv_lhr_own_tb: PASSED");
    $finish;
  end

endmodule
