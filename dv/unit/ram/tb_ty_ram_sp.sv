// RAM wrapper testbench

module tb_ty_ram_sp;

  localparam int unsigned OPS = 4000;

  logic i_clk = 1'b0;
  always #1 i_clk = !i_clk;

  int unsigned errors = 0;

  // Random reads and writes against a reference array, for one shape
  tb_ram_shape #(
    .DATA_W(256),
    .DEPTH (256)
  ) u_kv (
    .i_clk(i_clk)
  );
  tb_ram_shape #(
    .DATA_W(512),
    .DEPTH (128)
  ) u_coord (
    .i_clk(i_clk)
  );
  tb_ram_shape #(
    .DATA_W(324),
    .DEPTH (128)
  ) u_hash (
    .i_clk(i_clk)
  );
  tb_ram_shape #(
    .DATA_W(81),
    .DEPTH (1000)
  ) u_deep (
    .i_clk(i_clk)
  );
  tb_ram_shape #(
    .DATA_W(300),
    .DEPTH (40)
  ) u_shallow (
    .i_clk(i_clk)
  );
  tb_ram_shape #(
    .DATA_W(40),
    .DEPTH (4096)
  ) u_tall (
    .i_clk(i_clk)
  );
  tb_ram_shape #(
    .DATA_W(32),
    .DEPTH (16)
  ) u_small (
    .i_clk(i_clk)
  );

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_ty_ram_sp: %0d operations on each shape", OPS);
    repeat (OPS + 10) @(posedge i_clk);
    errors = u_kv.errors + u_coord.errors + u_hash.errors + u_deep.errors + u_shallow.errors +
             u_tall.errors + u_small.errors;
    if (errors == 0) $display("tb_ty_ram_sp: PASS");
    else $error("tb_ty_ram_sp: FAIL with %0d errors", errors);
    $finish;
  end

endmodule

module tb_ram_shape #(
  parameter  int unsigned DATA_W = 32,
  parameter  int unsigned DEPTH  = 16,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic i_clk
);

  logic                     en = 1'b0;
  logic                     we = 1'b0;
  logic        [ADDR_W-1:0] addr;
  logic        [DATA_W-1:0] wdata;
  logic        [DATA_W-1:0] rdata;
  logic        [DATA_W-1:0] model               [DEPTH];
  bit                       known               [DEPTH];
  logic        [DATA_W-1:0] expect_data;
  bit                       expect_known = 1'b0;
  int unsigned              errors = 0;
  int unsigned              reads = 0;

  ty_ram_sp #(
    .DATA_W(DATA_W),
    .DEPTH (DEPTH)
  ) u_dut (
    .i_clk  (i_clk),
    .i_en   (en),
    .i_we   (we),
    .i_addr (addr),
    .i_wdata(wdata),
    .o_rdata(rdata)
  );

  localparam int unsigned WORDS = (DATA_W + 31) / 32;

  function automatic logic [DATA_W-1:0] random_word();
    logic [WORDS*32-1:0] bits;
    for (int word = 0; word < WORDS; word++) bits[word*32+:32] = $urandom;
    return DATA_W'(bits);
  endfunction

  // Read data must match the last read and hold through writes and idle cycles
  always @(posedge i_clk) begin
    if (expect_known && rdata !== expect_data) begin
      errors++;
      $error("%m: read data mismatch at read %0d: %h, expected %h", reads, rdata, expect_data);
    end
    if (en && !we) begin
      expect_known <= known[addr];
      expect_data  <= model[addr];
      reads++;
    end
    if (en && we) begin
      model[addr] = wdata;
      known[addr] = 1'b1;
    end
    en    <= ($urandom % 4) != 0;
    we    <= ($urandom % 2) == 0;
    addr  <= ADDR_W'($urandom % DEPTH);
    wdata <= random_word();
  end

endmodule
