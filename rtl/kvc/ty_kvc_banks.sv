// KV banks and coordinate store

module ty_kvc_banks
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                    i_wr_valid,
    input  fill_wr_t                i_wr,
    output logic     [KV_BANKS-1:0] o_kv_busy,
    output logic                    o_coord_busy,

    input  logic [BANK_GROUPS-1:0]               i_k_en,
    input  logic [BANK_GROUPS-1:0][KV_ROW_W-1:0] i_k_row,
    output row_t [BANK_GROUPS-1:0]               o_k_data,
    input  logic [BANK_GROUPS-1:0]               i_v_en,
    input  logic [BANK_GROUPS-1:0][KV_ROW_W-1:0] i_v_row,
    output row_t [BANK_GROUPS-1:0]               o_v_data,

    input  logic [1:0]             i_coord_en,
    input  logic [1:0][SLOT_W-1:0] i_coord_row,
    output row_t [1:0]             o_coord_data
);

  logic [KV_BANKS-1:0] read_en;
  logic [KV_BANKS-1:0] bank_en;
  logic [KV_BANKS-1:0] bank_we;
  logic [KV_BANKS-1:0][KV_ROW_W-1:0] bank_addr;
  beat_t [KV_BANKS-1:0] bank_rdata;

  // Fill writes win every bank they touch
  always_comb begin
    for (int b = 0; b < KV_BANKS; b++) begin
      o_kv_busy[b] = i_wr_valid && i_wr.kv && i_wr.bank == KV_BANK_W'(b);
    end
  end
  assign o_coord_busy = i_wr_valid && !i_wr.kv;

  for (genvar g = 0; g < BANK_GROUPS; g++) begin : g_group
    for (genvar h = 0; h < BANK_HALVES; h++) begin : g_half
      localparam int unsigned B = g * BANK_HALVES + h;
      localparam bit IS_V = h >= HALF_V_LO;

      assign read_en[B]   = IS_V ? i_v_en[g] : i_k_en[g];
      assign bank_we[B]   = o_kv_busy[B];
      assign bank_en[B]   = bank_we[B] || read_en[B];
      assign bank_addr[B] = bank_we[B] ? i_wr.row : (IS_V ? i_v_row[g] : i_k_row[g]);

      ty_ram_sp #(
          .DATA_W(AXI_DATA_W),
          .DEPTH (KV_ROWS)
      ) u_bank (
          .i_clk  (i_clk),
          .i_en   (bank_en[B]),
          .i_we   (bank_we[B]),
          .i_addr (bank_addr[B]),
          .i_wdata(i_wr.data),
          .o_rdata(bank_rdata[B])
      );
    end

    assign o_k_data[g] = {
      bank_rdata[g*BANK_HALVES+HALF_K_LO+1], bank_rdata[g*BANK_HALVES+HALF_K_LO]
    };
    assign o_v_data[g] = {
      bank_rdata[g*BANK_HALVES+HALF_V_LO+1], bank_rdata[g*BANK_HALVES+HALF_V_LO]
    };
  end

  // Two copies of the coordinate store, each split into its two beats
  for (genvar c = 0; c < 2; c++) begin : g_copy
    beat_t [COORD_HALVES-1:0] coord_rdata;

    for (genvar h = 0; h < COORD_HALVES; h++) begin : g_half
      logic coord_we;

      assign coord_we = o_coord_busy && i_wr.half == 1'(h);

      ty_ram_sp #(
          .DATA_W(AXI_DATA_W),
          .DEPTH (KVC_SLOTS)
      ) u_coord (
          .i_clk  (i_clk),
          .i_en   (coord_we || i_coord_en[c]),
          .i_we   (coord_we),
          .i_addr (coord_we ? i_wr.slot : i_coord_row[c]),
          .i_wdata(i_wr.data),
          .o_rdata(coord_rdata[h])
      );
    end

    assign o_coord_data[c] = {coord_rdata[1], coord_rdata[0]};
  end

`ifndef SYNTHESIS
  // Readers must stay off a bank that a fill writes this cycle
  a_kv_read_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (read_en & o_kv_busy) == '0);
  a_coord_read_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_coord_busy |-> i_coord_en == '0);
`endif

endmodule
