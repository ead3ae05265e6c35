// Point store model for the accumulation testbench

module tb_fps_accum_store
  import ty_fps_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,

    input  logic   [SLOT_W-1:0] i_capture_index,
    output point_t              o_start_point,

    input  logic                    i_acc_rd_en,
    input  logic [STORE_BANK_W-1:0] i_acc_rd_bank,
    input  logic [ STORE_ROW_W-1:0] i_acc_rd_row,
    output logic [STORE_WORD_W-1:0] o_acc_rdata,
    input  logic                    i_acc_wr_en,
    input  logic [STORE_BANK_W-1:0] i_acc_wr_bank,
    input  logic [ STORE_ROW_W-1:0] i_acc_wr_row,
    input  logic [STORE_WORD_W-1:0] i_acc_wdata,

    input  logic    i_app_valid,
    output logic    o_app_ready,
    input  append_t i_app,

    input  logic                                  i_wide_rd_en,
    input  logic [ STORE_ROW_W-1:0]               i_wide_rd_row,
    output logic [ STORE_BANKS-1:0][STORE_WORD_W-1:0] o_wide_rdata,
    input  logic [ STORE_BANKS-1:0]               i_wide_wr_en,
    input  logic [ STORE_ROW_W-1:0]               i_wide_wr_row,
    input  logic [ STORE_BANKS-1:0][STORE_WORD_W-1:0] i_wide_wdata
);

  logic [STORE_WORD_W-1:0] mem[STORE_BANKS][STORE_ROWS];
  logic [ENTRY_W-1:0] lower[STORE_BANKS];
  bit lower_valid[STORE_BANKS];
  bit row_appended[STORE_BANKS][STORE_ROWS];
  int unsigned app_index = 0;
  bit appending = 1'b0;
  int errors = 0;

  // Fill the banks with garbage, as macros hold after power-up
  initial begin
    for (int b = 0; b < STORE_BANKS; b++) begin
      for (int r = 0; r < STORE_ROWS; r++) begin
        for (int w = 0; w < STORE_WORD_W / 32; w++) mem[b][r][w*32+:32] = $urandom();
      end
    end
  end

  function automatic logic [ENTRY_W-1:0] fps_entry(point_t point);
    fps_entry_t entry;
    entry          = '0;
    entry.point    = point;
    entry.distance = DIST_MAX;
    entry.taken    = 1'b0;
    return ENTRY_W'(entry);
  endfunction

  // Wait while the row that this append completes would meet the accumulation read's bank
  function automatic bit append_meets_read();
    for (int lane = 0; lane < 2; lane++) begin
      int unsigned index;
      index = app_index + lane;
      if (i_app.valid[lane] && index[5] && i_acc_rd_en
          && i_acc_rd_bank == STORE_BANK_W'(index % STORE_BANKS)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  assign o_app_ready = i_rst_n && !append_meets_read();

  always @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      app_index = 0;
      appending = 1'b0;
      for (int b = 0; b < STORE_BANKS; b++) lower_valid[b] = 1'b0;
    end else begin
      // Accumulation port: one bank read and one bank write on another bank
      if (i_acc_rd_en && i_acc_wr_en && i_acc_rd_bank == i_acc_wr_bank) begin
        errors++;
        $display("store: read and write of bank %0d in one cycle", i_acc_rd_bank);
      end
      if (i_acc_rd_en) begin
        if (appending && row_appended[i_acc_rd_bank][i_acc_rd_row]) begin
          errors++;
          $display("store: bank %0d row %0d read after an append rewrote it", i_acc_rd_bank,
                   i_acc_rd_row);
        end
        o_acc_rdata <= mem[i_acc_rd_bank][i_acc_rd_row];
      end
      if (i_acc_wr_en) mem[i_acc_wr_bank][i_acc_wr_row] = i_acc_wdata;

      // Appends: hold a lower entry until the upper entry of its row arrives
      if (i_app_valid && o_app_ready) begin
        if (app_index == 0) begin
          appending = 1'b1;
          for (int b = 0; b < STORE_BANKS; b++) begin
            for (int r = 0; r < STORE_ROWS; r++) row_appended[b][r] = 1'b0;
          end
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (i_app.valid[lane]) begin
            int unsigned bank;
            int unsigned row;
            bank = app_index % STORE_BANKS;
            row  = app_index / (2 * STORE_BANKS);
            if (app_index[5]) begin
              mem[bank][row] = {fps_entry(i_app.point[lane]), lower[bank]};
              row_appended[bank][row] = 1'b1;
              lower_valid[bank] = 1'b0;
            end else begin
              lower[bank] = fps_entry(i_app.point[lane]);
              lower_valid[bank] = 1'b1;
            end
            if (app_index == i_capture_index) o_start_point <= i_app.point[lane];
            app_index++;
          end
        end
        if (i_app.last) begin
          for (int b = 0; b < STORE_BANKS; b++) begin
            if (lower_valid[b]) begin
              int unsigned row;
              row = (app_index - 1) / (2 * STORE_BANKS);
              mem[b][row][ENTRY_W-1:0] = lower[b];
              lower_valid[b] = 1'b0;
            end
          end
          app_index = 0;
          appending = 1'b0;
        end
      end

      // Wide port
      if (i_wide_rd_en) begin
        for (int b = 0; b < STORE_BANKS; b++) o_wide_rdata[b] <= mem[b][i_wide_rd_row];
      end
      for (int b = 0; b < STORE_BANKS; b++) begin
        if (i_wide_wr_en[b]) mem[b][i_wide_wr_row] = i_wide_wdata[b];
      end
    end
  end

endmodule
