// RAM FIFO testbench

module tb_ty_fifo_ram;
  localparam int unsigned DATA_W = 40;
  localparam int unsigned DEPTH = 16;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              flush = 1'b0;
  logic              in_valid = 1'b0;
  logic              in_ready;
  logic [DATA_W-1:0] in_data = '0;
  logic              out_valid;
  logic              out_ready = 1'b0;
  logic [DATA_W-1:0] out_data;
  logic [4:0]        count;

  logic [DATA_W-1:0] expected[$];
  int                errors = 0;
  int                popped = 0;
  logic              taken = 1'b0;

  always #1 clk = ~clk;

  ty_fifo_ram #(
    .DATA_W(DATA_W),
    .DEPTH (DEPTH)
  ) u_dut (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_flush(flush),
    .i_valid(in_valid),
    .o_ready(in_ready),
    .i_data (in_data),
    .o_valid(out_valid),
    .i_ready(out_ready),
    .o_data (out_data),
    .o_count(count)
  );

  // Score every word in order
  always @(posedge clk) begin
    taken <= in_valid && in_ready;
    if (rst_n && !flush) begin
      if (in_valid && in_ready) expected.push_back(in_data);
      if (out_valid && out_ready) begin
        if (expected.size() == 0 || out_data !== expected[0]) begin
          errors++;
          $display("word %0d wrong: got %h", popped, out_data);
        end
        if (expected.size() != 0) void'(expected.pop_front());
        popped++;
      end
    end
  end

  // Drive random traffic at several rates
  task automatic run_phase(int cycles, int in_pct, int out_pct);
    repeat (cycles) begin
      @(negedge clk);
      if (!in_valid || taken) begin
        in_valid = ($urandom_range(99) < in_pct);
        in_data  = {$urandom, $urandom};
      end
      out_ready = ($urandom_range(99) < out_pct);
    end
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_phase(2000, 50, 50);
    run_phase(2000, 90, 20);
    run_phase(2000, 20, 90);
    run_phase(2000, 100, 100);
    @(negedge clk);
    flush = 1'b1;
    in_valid = 1'b0;
    @(negedge clk);
    flush = 1'b0;
    expected.delete();
    run_phase(2000, 60, 60);
    out_ready = 1'b1;
    do @(negedge clk); while (in_valid && !taken);
    in_valid = 1'b0;
    repeat (40) @(negedge clk);
    if (expected.size() != 0) begin
      errors++;
      $display("%0d words never came out", expected.size());
    end
    $display("tb_ty_fifo_ram: %0d words checked", popped);
    if (errors != 0) $error("tb_ty_fifo_ram: FAIL, %0d errors", errors);
    else $display("tb_ty_fifo_ram: PASS");
    $finish;
  end
endmodule
