// Selection store index harness under random traffic

module fv_sel_store_tb;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DATA_W = 4;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              flush;
  logic              valid;
  logic [DATA_W-1:0] data;
  logic              ready;
  int unsigned       seed;
  int unsigned       full_cycles;
  int unsigned       wraps;

  always #1 clk = !clk;

  fv_sel_store #(
    .DATA_W(DATA_W)
  ) u_harness (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_flush(flush),
    .i_valid(valid),
    .i_data (data),
    .i_ready(ready)
  );

  // Drive random traffic after each edge, with phases that fill and drain the store
  always @(posedge clk) begin
    int unsigned phase;
    phase = ($time / 2000) % 3;
    flush <= ($urandom % 400) == 0;
    valid <= ($urandom % 4) < ((phase == 0) ? 3 : 1) + 1;
    data  <= DATA_W'($urandom);
    ready <= ($urandom % 4) < ((phase == 1) ? 3 : 1) + 1;
  end

  // Count the cycles that reach the last entry, so the run shows that the indices wrapped
  always @(posedge clk) begin
    if (rst_n && !u_harness.o_ready) full_cycles++;
    if (rst_n && u_harness.u_dut.rd_ptr_r == u_harness.DEPTH - 1 && u_harness.o_valid
        && ready && !flush)
      wraps++;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    flush       = 1'b0;
    valid       = 1'b0;
    data        = '0;
    ready       = 1'b0;
    full_cycles = 0;
    wraps       = 0;

    // Reset, run, reset in mid-traffic, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_sel_store_tb: traffic for %0d cycles", CYCLES);
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_sel_store_tb: reset in mid-traffic");
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("fv_sel_store_tb: %0d cycles full, %0d reads of the last entry", full_cycles, wraps);
    if (full_cycles == 0 || wraps == 0) begin
      $error("fv_sel_store_tb: the store never filled or its read index never wrapped");
    end else begin
      $display("fv_sel_store_tb: PASSED");
    end
    $finish;
  end

endmodule
