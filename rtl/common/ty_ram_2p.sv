// One-read one-write RAM wrapper

module ty_ram_2p #(
    parameter  int unsigned DATA_W = 32,
    parameter  int unsigned DEPTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [DATA_W-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [DATA_W-1:0] o_rdata
);

  // Arrays over this size become PDK register files, in simulation too. TY_RAM_FLOPS keeps them in
  // flops for the formal harnesses' simulations, which look into the flop array.
  localparam int unsigned FLOP_MAX_BITS = 4096;
`ifdef TY_RAM_FLOPS
  localparam bit USE_MACROS = 1'b0;
`else
  localparam bit USE_MACROS = (DATA_W * DEPTH > FLOP_MAX_BITS);
`endif

  // Macro shape by depth: 32x46, or rows of 64x64. The 128x64 register file is left out because
  // its pins sit beside its supply straps and the router cannot reach them within the spacing rules.
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : 64;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (DATA_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

  if (USE_MACROS) begin : g_macros
    logic [        ROWS-1:0][PAD_W-1:0] row_rdata;
    logic [       PAD_W-1:0]            wdata_pad;
    logic [MACRO_ADDR_W-1:0]            macro_waddr;
    logic [MACRO_ADDR_W-1:0]            macro_raddr;
    logic [       ROW_W-1:0]            write_row;
    logic [       ROW_W-1:0]            read_row;
    logic [      DATA_W-1:0]            macro_rdata;
    logic                               read_r;
    logic [      DATA_W-1:0]            hold_r;

    assign wdata_pad = PAD_W'(i_wdata);

    // Split the addresses into macro row and word
    if (ROWS > 1) begin : g_rows
      assign macro_waddr = i_waddr[MACRO_ADDR_W-1:0];
      assign macro_raddr = i_raddr[MACRO_ADDR_W-1:0];
      assign write_row   = i_waddr[ADDR_W-1:MACRO_ADDR_W];
      assign read_row    = i_raddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_waddr = MACRO_ADDR_W'(i_waddr);
      assign macro_raddr = MACRO_ADDR_W'(i_raddr);
      assign write_row   = '0;
      assign read_row    = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic write;
      logic read;

      assign write = i_we && (write_row == ROW_W'(row));
      assign read  = i_re && (read_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] col_wdata;
        logic [MACRO_WIDTH-1:0] col_rdata;

        assign col_wdata = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = col_rdata;

        // The mask is tied high because every write fills a whole word
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (read),
              .wen_in   (write),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (col_wdata),
              .wmask_in ('1),
              .rdata_out(col_rdata)
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (read),
              .wen_in   (write),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (col_wdata),
              .wmask_in ('1),
              .rdata_out(col_rdata)
          );
        end
      end
    end

    // Select the row of the last read
    if (ROWS > 1) begin : g_read_row
      logic [ROW_W-1:0] read_row_r;

      always_ff @(posedge i_clk) begin
        if (i_re) read_row_r <= read_row;
      end

      assign macro_rdata = DATA_W'(row_rdata[read_row_r]);
    end else begin : g_read_one
      assign macro_rdata = DATA_W'(row_rdata[0]);
    end

    // No reset: the flag is known one cycle after i_re is
    always_ff @(posedge i_clk) begin
      read_r <= i_re;
    end

    // Hold the read word, because a register file drives no defined word after a cycle without
    // a read
    always_ff @(posedge i_clk) begin
      if (read_r) hold_r <= macro_rdata;
    end

    assign o_rdata = read_r ? macro_rdata : hold_r;
  end else begin : g_flops
    // One cycle read latency; read data holds until the next read
    logic [DATA_W-1:0] mem_r[DEPTH];
    logic [DATA_W-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) mem_r[i_waddr] <= i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (i_re) rdata_r <= mem_r[i_raddr];
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  // The macros leave a read of the word being written undefined
  a_no_read_of_write :
  assert property (@(posedge i_clk) !(i_we && i_re && i_waddr == i_raddr));
  a_waddr_in_range :
  assert property (@(posedge i_clk) i_we |-> {1'b0, i_waddr} < (ADDR_W + 1)'(DEPTH));
  a_raddr_in_range :
  assert property (@(posedge i_clk) i_re |-> {1'b0, i_raddr} < (ADDR_W + 1)'(DEPTH));
`endif

endmodule
