// Two-port RAM FIFO testbench

module tb_ty_fifo_2p;
  localparam int unsigned DATA_W = 72;
  localparam int unsigned DEPTH = 24;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // A word must be readable this many cycles after it is written
  localparam int unsigned READ_LAT = 3;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                flush = 1'b0;
  logic                in_valid = 1'b0;
  logic                in_ready;
  logic   [DATA_W-1:0] in_data = '0;
  logic                out_valid;
  logic                out_ready = 1'b0;
  logic   [DATA_W-1:0] out_data;
  logic   [ CNT_W-1:0] count;

  logic   [DATA_W-1:0] expected         [$];
  longint              written_at       [$];
  longint              cycle = 0;
  int                  errors = 0;
  int                  popped = 0;
  int                  late = 0;
  int                  full_cycles = 0;
  logic                taken = 1'b0;

  always #1 clk = ~clk;

  ty_fifo_2p #(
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

  // Score every word in order, its count and its read latency
  always @(posedge clk) begin
    cycle <= cycle + 1;
    taken <= in_valid && in_ready;
    if (!rst_n && (in_ready || out_valid)) begin
      errors++;
      $display("cycle %0d: handshake output high in reset", cycle);
    end
    if (rst_n && !flush) begin
      if (count != CNT_W'(expected.size())) begin
        errors++;
        $display("cycle %0d: count %0d, model %0d", cycle, count, expected.size());
      end
      if (in_ready != (expected.size() < DEPTH)) begin
        errors++;
        $display("cycle %0d: ready %0b with %0d words", cycle, in_ready, expected.size());
      end
      if (expected.size() == DEPTH) full_cycles++;
      if (!out_valid && written_at.size() != 0 && cycle - written_at[0] >= longint'(READ_LAT)) begin
        late++;
        $display("cycle %0d: word written at %0d not readable", cycle, written_at[0]);
      end
      if (out_valid && out_ready) begin
        if (expected.size() == 0 || out_data !== expected[0]) begin
          errors++;
          $display("word %0d wrong: got %h", popped, out_data);
        end
        if (expected.size() != 0) begin
          void'(expected.pop_front());
          void'(written_at.pop_front());
        end
        popped++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        written_at.push_back(cycle);
      end
    end
  end

  // Drive random traffic at several rates
  task automatic run_phase(int cycles, int in_pct, int out_pct);
    $display("tb_ty_fifo_2p: %0d cycles, %0d%% in, %0d%% out", cycles, in_pct, out_pct);
    repeat (cycles) begin
      @(negedge clk);
      if (!in_valid || taken) begin
        in_valid = ($urandom_range(99) < in_pct);
        in_data  = DATA_W'({$urandom, $urandom, $urandom});
      end
      out_ready = ($urandom_range(99) < out_pct);
    end
  endtask

  // Fill to a level, then drain back to back as the softmax passes do
  task automatic run_bursts(int bursts);
    $display("tb_ty_fifo_2p: %0d bursts drained back to back", bursts);
    repeat (bursts) begin
      int level;
      level = $urandom_range(DEPTH, 1);
      out_ready = 1'b0;
      while (expected.size() < level) begin
        @(negedge clk);
        if (!in_valid || taken) begin
          in_valid = ($urandom_range(99) < 70);
          in_data  = DATA_W'({$urandom, $urandom, $urandom});
        end
      end
      @(negedge clk);
      in_valid = 1'b0;
      repeat ($urandom_range(4)) @(negedge clk);
      out_ready = 1'b1;
      while (expected.size() != 0) begin
        @(negedge clk);
        if (!in_valid || taken) begin
          in_valid = ($urandom_range(99) < 40);
          in_data  = DATA_W'({$urandom, $urandom, $urandom});
        end
      end
    end
    in_valid  = 1'b0;
    out_ready = 1'b0;
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_phase(3000, 50, 50);
    run_phase(3000, 90, 20);
    run_phase(3000, 20, 90);
    run_phase(3000, 100, 100);
    run_phase(3000, 100, 70);
    run_bursts(200);

    // Flush mid-traffic
    $display("tb_ty_fifo_2p: flush");
    run_phase(500, 80, 30);
    @(negedge clk);
    flush = 1'b1;
    in_valid = 1'b0;
    @(negedge clk);
    flush = 1'b0;
    expected.delete();
    written_at.delete();
    run_phase(3000, 60, 60);

    // Reset mid-traffic, then write in the first cycle after it
    $display("tb_ty_fifo_2p: reset");
    run_phase(500, 80, 30);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    expected.delete();
    written_at.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    in_valid = 1'b1;
    in_data = DATA_W'({$urandom, $urandom, $urandom});
    run_phase(3000, 60, 60);

    out_ready = 1'b1;
    do @(negedge clk); while (in_valid && !taken);
    in_valid = 1'b0;
    repeat (40) @(negedge clk);
    if (expected.size() != 0) begin
      errors++;
      $display("%0d words never came out", expected.size());
    end
    if (full_cycles == 0) begin
      errors++;
      $display("the FIFO never filled");
    end
    $display("tb_ty_fifo_2p: %0d words checked, %0d cycles full, %0d late", popped, full_cycles,
             late);
    if (errors != 0 || late != 0) $error("tb_ty_fifo_2p: FAIL, %0d errors, %0d late", errors, late);
    else $display("tb_ty_fifo_2p: PASS");
    $finish;
  end
endmodule
