// RAM wrapper read hold testbench

module tb_ty_ram_hold;

  localparam int unsigned OPS = 6000;

  logic i_clk = 1'b0;
  always #1 i_clk = !i_clk;

  int unsigned errors = 0;

  // Single-port wrappers: rows of 256x32 macros, and one 256x256 macro
  tb_hold_ram #(
    .TWO_PORT(1'b0),
    .DATA_W  (81),
    .DEPTH   (1000)
  ) u_sp_rows (
    .i_clk(i_clk)
  );
  tb_hold_ram #(
    .TWO_PORT(1'b0),
    .DATA_W  (256),
    .DEPTH   (256)
  ) u_sp_wide (
    .i_clk(i_clk)
  );

  // Two-port wrappers: rows of 64x64 register files, and columns of 32x46
  tb_hold_ram #(
    .TWO_PORT(1'b1),
    .DATA_W  (100),
    .DEPTH   (200)
  ) u_2p_rows (
    .i_clk(i_clk)
  );
  tb_hold_ram #(
    .TWO_PORT(1'b1),
    .DATA_W  (160),
    .DEPTH   (32)
  ) u_2p_cols (
    .i_clk(i_clk)
  );

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_ty_ram_hold: %0d cycles on each wrapper", OPS);
    repeat (OPS + 10) @(posedge i_clk);
    u_sp_rows.report();
    u_sp_wide.report();
    u_2p_rows.report();
    u_2p_cols.report();
    errors = u_sp_rows.errors + u_sp_wide.errors + u_2p_rows.errors + u_2p_cols.errors;
    if (u_sp_rows.idle_checks == 0 || u_sp_rows.write_checks == 0 ||
        u_sp_wide.idle_checks == 0 || u_sp_wide.write_checks == 0 ||
        u_2p_rows.idle_checks == 0 || u_2p_rows.write_checks == 0 ||
        u_2p_cols.idle_checks == 0 || u_2p_cols.write_checks == 0) begin
      $error("tb_ty_ram_hold: FAIL, a wrapper saw no check after an idle or a write cycle");
    end else if (errors == 0) begin
      $display("tb_ty_ram_hold: PASS");
    end else begin
      $error("tb_ty_ram_hold: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule

// Phases of the reader: reads, then a stall of idle cycles or writes elsewhere
typedef enum logic [1:0] {
  PHASE_READ,
  PHASE_IDLE,
  PHASE_WRITE,
  PHASE_MIXED
} tb_hold_phase_e;

// One wrapper, ty_ram_sp or ty_ram_2p, against a reference array
module tb_hold_ram #(
  parameter  bit          TWO_PORT = 1'b0,
  parameter  int unsigned DATA_W   = 32,
  parameter  int unsigned DEPTH    = 256,
  localparam int unsigned ADDR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic i_clk
);

  localparam int unsigned WORDS = (DATA_W + 31) / 32;

  // Single-port controls
  logic                        en = 1'b0;
  logic           [ADDR_W-1:0] addr = '0;

  // Two-port controls
  logic                        re = 1'b0;
  logic           [ADDR_W-1:0] raddr = '0;
  logic           [ADDR_W-1:0] waddr = '0;

  logic                        we = 1'b0;
  logic           [DATA_W-1:0] wdata = '0;
  logic           [DATA_W-1:0] rdata;

  logic           [DATA_W-1:0] model               [DEPTH];
  logic           [ADDR_W-1:0] last_read = '0;
  logic           [DATA_W-1:0] expect_data;
  bit                          expect_known = 1'b0;
  bit                          after_read = 1'b0;
  bit                          after_write = 1'b0;
  tb_hold_phase_e              phase = PHASE_READ;
  int unsigned                 phase_left = 0;
  int unsigned                 filled = 0;
  int unsigned                 cycle = 0;
  int unsigned                 errors = 0;
  int unsigned                 reads = 0;
  int unsigned                 idle_checks = 0;
  int unsigned                 write_checks = 0;

  if (TWO_PORT) begin : g_2p
    ty_ram_2p #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
    ) u_dut (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
    );
  end else begin : g_sp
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
  end

  function automatic logic [DATA_W-1:0] random_word();
    logic [WORDS*32-1:0] bits;
    for (int word = 0; word < WORDS; word++) bits[word*32+:32] = $urandom;
    return DATA_W'(bits);
  endfunction

  function automatic logic [ADDR_W-1:0] other_addr(logic [ADDR_W-1:0] avoid);
    logic [ADDR_W-1:0] pick;
    do pick = ADDR_W'($urandom % DEPTH); while (pick == avoid);
    return pick;
  endfunction

  // Pick a new phase when the last one has run out
  task automatic next_phase();
    if (phase_left == 0) begin
      phase      = tb_hold_phase_e'($urandom % 4);
      phase_left = 1 + $urandom % 6;
    end
    phase_left--;
  endtask

  // Drive the single port: fill every word first, then run the phases
  task automatic drive_single_port();
    if (filled < DEPTH) begin
      en    <= 1'b1;
      we    <= 1'b1;
      addr  <= ADDR_W'(filled);
      wdata <= random_word();
      filled++;
    end else begin
      next_phase();
      wdata <= random_word();
      case (phase)
        PHASE_READ: begin
          en   <= 1'b1;
          we   <= 1'b0;
          addr <= ADDR_W'($urandom % DEPTH);
        end
        PHASE_IDLE: begin
          en   <= 1'b0;
          we   <= $urandom % 2 == 0;
          addr <= ADDR_W'($urandom % DEPTH);
        end
        PHASE_WRITE: begin
          en   <= 1'b1;
          we   <= 1'b1;
          addr <= other_addr(en && !we ? addr : last_read);
        end
        default: begin
          en   <= $urandom % 2 == 0;
          we   <= 1'b1;
          addr <= other_addr(en && !we ? addr : last_read);
        end
      endcase
    end
  endtask

  // Drive both ports: fill every word first, then run the phases
  task automatic drive_two_port();
    logic [ADDR_W-1:0] next_raddr;
    if (filled < DEPTH) begin
      we    <= 1'b1;
      waddr <= ADDR_W'(filled);
      wdata <= random_word();
      re    <= 1'b0;
      filled++;
    end else begin
      next_phase();
      next_raddr = ADDR_W'($urandom % DEPTH);
      wdata <= random_word();
      raddr <= next_raddr;
      case (phase)
        PHASE_READ: begin
          re    <= 1'b1;
          we    <= $urandom % 2 == 0;
          waddr <= other_addr(next_raddr);
        end
        PHASE_IDLE: begin
          re <= 1'b0;
          we <= 1'b0;
        end
        PHASE_WRITE: begin
          re    <= 1'b0;
          we    <= 1'b1;
          waddr <= other_addr(re ? raddr : last_read);
        end
        default: begin
          re    <= 1'b0;
          we    <= $urandom % 2 == 0;
          waddr <= other_addr(re ? raddr : last_read);
        end
      endcase
    end
  endtask

  // Check the word of the last read in every cycle until the next read
  always @(posedge i_clk) begin
    logic              read;
    logic              write;
    logic [ADDR_W-1:0] read_addr;
    logic [ADDR_W-1:0] write_addr;
    cycle <= cycle + 1;
    if (expect_known) begin
      if (rdata !== expect_data) begin
        errors++;
        if (errors <= 10)
          $error(
            "%m: cycle %0d, read %0d of word %0d: %h, expected %h (%s)",
            cycle,
            reads,
            last_read,
            rdata,
            expect_data,
            after_read ? "read cycle before" : after_write ? "after a write" : "after idle"
          );
      end
      if (!after_read && after_write) write_checks++;
      else if (!after_read) idle_checks++;
    end

    // Score this cycle's operations, the read before the write
    read       = TWO_PORT ? re : en && !we;
    write      = TWO_PORT ? we : en && we;
    read_addr  = TWO_PORT ? raddr : addr;
    write_addr = TWO_PORT ? waddr : addr;
    after_read  <= read;
    after_write <= read ? 1'b0 : write ? 1'b1 : after_write;
    if (read) begin
      expect_known <= 1'b1;
      expect_data  <= model[read_addr];
      last_read    <= read_addr;
      reads++;
    end
    if (write) model[write_addr] = wdata;

    // Drive the next operations
    if (TWO_PORT) drive_two_port();
    else drive_single_port();
  end

  task automatic report();
    $display("%m: %0d reads, %0d checks after idle cycles, %0d after writes, %0d errors", reads,
             idle_checks, write_checks, errors);
  endtask

endmodule
