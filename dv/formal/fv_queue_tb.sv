// Queue harnesses under random traffic

module fv_queue_tb;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DATA_W = 8;
  localparam int unsigned UNITS = 3;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic [UNITS-1:0]             flush;
  logic [UNITS-1:0]             valid;
  logic [UNITS-1:0][DATA_W-1:0] data;
  logic [UNITS-1:0]             ready;
  logic [UNITS-1:0]             pick;
  int unsigned                  seed;

  always #1 clk = !clk;

  // Harnesses: FIFO of depth 4, FIFO of depth 3, skid slice
  fv_queue #(
    .SKID  (1'b0),
    .DATA_W(DATA_W),
    .DEPTH (4)
  ) u_fifo4 (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_flush(flush[0]),
    .i_valid(valid[0]),
    .i_data (data[0]),
    .i_ready(ready[0]),
    .i_pick (pick[0])
  );

  fv_queue #(
    .SKID  (1'b0),
    .DATA_W(DATA_W),
    .DEPTH (3)
  ) u_fifo3 (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_flush(flush[1]),
    .i_valid(valid[1]),
    .i_data (data[1]),
    .i_ready(ready[1]),
    .i_pick (pick[1])
  );

  fv_queue #(
    .SKID  (1'b1),
    .DATA_W(DATA_W)
  ) u_skid (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_flush(flush[2]),
    .i_valid(valid[2]),
    .i_data (data[2]),
    .i_ready(ready[2]),
    .i_pick (pick[2])
  );

  // Drive random traffic after each edge, with phases of high and low pressure
  always @(posedge clk) begin
    int unsigned phase;
    phase = ($time / 2000) % 3;
    for (int u = 0; u < UNITS; u++) begin
      flush[u] <= ($urandom % 400) == 0;
      valid[u] <= ($urandom % 4) < ((phase == 0) ? 3 : 1) + 1;
      data[u]  <= DATA_W'($urandom);
      ready[u] <= ($urandom % 4) < ((phase == 1) ? 3 : 1) + 1;
      pick[u]  <= ($urandom % 3) == 0;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    flush = '0;
    valid = '0;
    data  = '0;
    ready = '0;
    pick  = '0;

    // Reset, run, reset in mid-traffic, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_queue_tb: traffic for %0d cycles", CYCLES);
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_queue_tb: reset in mid-traffic");
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("fv_queue_tb: PASSED");
    $finish;
  end

endmodule
