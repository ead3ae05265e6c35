// Single-port RAM wrapper

module ty_ram_sp #(
  parameter  int unsigned DATA_W = 32,
  parameter  int unsigned DEPTH  = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [DATA_W-1:0] i_wdata,
  output logic [DATA_W-1:0] o_rdata
);

  // Arrays over this size become PDK macros, in simulation too. TY_RAM_FLOPS keeps them in
  // flops for the formal harnesses' simulations, which look into the flop array.
  localparam int unsigned FLOP_MAX_BITS = 4096;
`ifdef TY_RAM_FLOPS
  localparam bit USE_MACROS = 1'b0;
`else
  localparam bit USE_MACROS = (DATA_W * DEPTH > FLOP_MAX_BITS);
`endif

  // Macro shape by depth: 64x256, 128x64, 256x256 or 256x32, 2048x39
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : (DEPTH < 2048) ? 256 : 2048;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 64) ? 256 :
                                        (MACRO_DEPTH == 128) ? 64 :
                                        (MACRO_DEPTH == 2048) ? 39 :
                                        (DATA_W >= 192) ? 256 : 32;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (DATA_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

  if (USE_MACROS) begin : g_macros
    logic [        ROWS-1:0][PAD_W-1:0] row_rdata;
    logic [       PAD_W-1:0]            wdata_pad;
    logic [MACRO_ADDR_W-1:0]            macro_addr;
    logic [       ROW_W-1:0]            row_sel;
    logic [      DATA_W-1:0]            macro_rdata;
    logic                               read_r;
    logic [      DATA_W-1:0]            hold_r;

    assign wdata_pad = PAD_W'(i_wdata);

    // Split the address into macro row and word
    if (ROWS > 1) begin : g_rows
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign row_sel    = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(i_addr);
      assign row_sel    = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        ty_ram_macro #(
          .WIDTH(MACRO_WIDTH),
          .DEPTH(MACRO_DEPTH)
        ) u_macro (
          .i_clk  (i_clk),
          .i_en   (i_en && (row_sel == ROW_W'(row))),
          .i_we   (i_we),
          .i_addr (macro_addr),
          .i_wdata(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .o_rdata(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Select the row of the last read
    if (ROWS > 1) begin : g_read_row
      logic [ROW_W-1:0] read_row_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) read_row_r <= row_sel;
      end

      assign macro_rdata = DATA_W'(row_rdata[read_row_r]);
    end else begin : g_read_one
      assign macro_rdata = DATA_W'(row_rdata[0]);
    end

    // No reset: the flag is known one cycle after i_en and i_we are
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
    end

    // Hold the read word, because a macro drives no defined word after a cycle without a read
    // and the old word of the address after a write
    always_ff @(posedge i_clk) begin
      if (read_r) hold_r <= macro_rdata;
    end

    assign o_rdata = read_r ? macro_rdata : hold_r;
  end else begin : g_flops
    // One cycle read latency; read data holds until the next read
    logic [DATA_W-1:0] mem_r[DEPTH];
    logic [DATA_W-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem_r[i_addr] <= i_wdata;
        else rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge i_clk) i_en |-> {1'b0, i_addr} < (ADDR_W + 1)'(DEPTH));
`endif

endmodule
