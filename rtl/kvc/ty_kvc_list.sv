// Page list copy in two banks

module ty_kvc_list
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic     i_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The group tag and last flag of a write are for the group table only
    input list_wr_t i_wr,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                       i_rd_en,
    input  logic      [LIST_ROW_W-1:0] i_rd_row,
    output logic                       o_rd_busy,
    output list_row_t                  o_rd_data
);

  logic                       wr_valid_r;
  logic      [LIST_ROW_W-1:0] wr_row_r;
  list_row_t                  wr_data_r;
  logic                       rd_bank_r;
  list_row_t [           1:0] rdata;

  // Register the write; it takes its bank this cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= i_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      wr_row_r  <= i_wr.row;
      wr_data_r <= i_wr.data;
    end
    if (i_rd_en) rd_bank_r <= i_rd_row[0];
  end

  assign o_rd_busy = wr_valid_r && wr_row_r[0] == i_rd_row[0];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic we;
    logic re;

    assign we = wr_valid_r && wr_row_r[0] == 1'(b);
    assign re = i_rd_en && i_rd_row[0] == 1'(b);

    ty_ram_sp #(
        .DATA_W($bits(list_row_t)),
        .DEPTH (LIST_BANK_ROWS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (we || re),
        .i_we   (we),
        .i_addr (we ? wr_row_r[LIST_ROW_W-1:1] : i_rd_row[LIST_ROW_W-1:1]),
        .i_wdata(wr_data_r),
        .o_rdata(rdata[b])
    );
  end

  assign o_rd_data = rdata[rd_bank_r];

`ifndef SYNTHESIS
  a_read_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_rd_en |-> !o_rd_busy);
`endif

endmodule
