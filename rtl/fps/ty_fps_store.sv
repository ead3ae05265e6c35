// Tychy-FPS point store

module ty_fps_store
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

    input  logic                                     i_wide_rd_en,
    input  logic [STORE_ROW_W-1:0]                   i_wide_rd_row,
    output logic [STORE_BANKS-1:0][STORE_WORD_W-1:0] o_wide_rdata,
    input  logic [STORE_BANKS-1:0]                   i_wide_wr_en,
    input  logic [STORE_ROW_W-1:0]                   i_wide_wr_row,
    input  logic [STORE_BANKS-1:0][STORE_WORD_W-1:0] i_wide_wdata
);

  localparam int unsigned APP_INDEX_W = SLOT_W + 1;
  localparam int unsigned HALF_BIT = STORE_BANK_W;
  localparam int unsigned APP_LANES = 2;

  typedef logic [STORE_BANKS-1:0] bank_mask_t;
  typedef logic [APP_INDEX_W-1:0] app_index_t;

  // Bank ports
  logic       [ STORE_BANKS-1:0]                   bank_en;
  logic       [ STORE_BANKS-1:0]                   bank_we;
  logic       [ STORE_BANKS-1:0][ STORE_ROW_W-1:0] bank_addr;
  logic       [ STORE_BANKS-1:0][STORE_WORD_W-1:0] bank_wdata;
  logic       [ STORE_BANKS-1:0][STORE_WORD_W-1:0] bank_rdata;

  // Accumulation port
  bank_mask_t                                      acc_rd_hit;
  bank_mask_t                                      acc_wr_hit;
  bank_mask_t                                      acc_busy;
  logic       [STORE_BANK_W-1:0]                   acc_rd_bank_r;
  logic                                            acc_read_r;
  logic       [STORE_WORD_W-1:0]                   acc_row;
  logic       [STORE_WORD_W-1:0]                   acc_rdata_r;

  // Append skid buffer
  logic                                            skid_valid_r;
  append_t                                         skid_r;

  // Append state
  app_index_t                                      app_index_r;
  point_t     [ STORE_BANKS-1:0]                   half_row_r;
  logic       [ STORE_ROW_W-1:0]                   half_row_addr_r;
  bank_mask_t                                      pending_r;
  bank_mask_t                                      pending_nxt;
  logic                                            flush_r;
  logic                                            flush_nxt;
  point_t                                          start_point_r;

  // Appends of this cycle
  logic                                            app_in_take;
  logic                                            app_valid;
  append_t                                         app;
  logic                                            app_take;
  app_index_t [   APP_LANES-1:0]                   lane_index;
  logic       [   APP_LANES-1:0]                   lane_valid;
  logic       [   APP_LANES-1:0]                   lane_offered;
  logic       [   APP_LANES-1:0]                   lane_upper;
  logic       [   APP_LANES-1:0][STORE_BANK_W-1:0] lane_bank;
  logic       [   APP_LANES-1:0][ STORE_ROW_W-1:0] lane_row;
  logic       [   APP_LANES-1:0]                   lane_wait;
  app_index_t                                      app_taken;
  app_index_t                                      index_plus_two;

  // Append and flush writes
  bank_mask_t                                      app_wr;
  logic       [ STORE_BANKS-1:0][ STORE_ROW_W-1:0] app_wr_row;
  bank_mask_t                                      flush_wr;
  logic       [ STORE_BANKS-1:0][STORE_WORD_W-1:0] app_word;
  bank_mask_t                                      bank_read;
  bank_mask_t                                      bank_write;

  // Entries as the lanes first see them
  function automatic fps_entry_t fresh_entry(point_t point);
    fps_entry_t entry;
    entry          = '0;
    entry.distance = DIST_MAX;
    entry.point    = point;
    return entry;
  endfunction

  // Upper halves past the last entry get a taken filler, so that no read of them is unknown
  function automatic fps_entry_t filler_entry();
    fps_entry_t entry;
    entry       = '0;
    entry.taken = 1'b1;
    return entry;
  endfunction

  // Decode the accumulation port
  always_comb begin
    acc_rd_hit = '0;
    acc_wr_hit = '0;
    if (i_acc_rd_en) acc_rd_hit[i_acc_rd_bank] = 1'b1;
    if (i_acc_wr_en) acc_wr_hit[i_acc_wr_bank] = 1'b1;
  end

  assign acc_busy = acc_rd_hit | acc_wr_hit;

  // Place the next two entries of the append run
  always_comb begin
    for (int k = 0; k < APP_LANES; k++) begin
      lane_index[k] = app_index_r + app_index_t'(k);
      lane_upper[k] = lane_index[k][HALF_BIT];
      lane_bank[k] = lane_index[k][STORE_BANK_W-1:0];
      lane_row[k] = lane_index[k][HALF_BIT+1+:STORE_ROW_W];
      lane_wait[k]  = lane_upper[k] &&
          ((i_acc_rd_en && i_acc_rd_bank == lane_bank[k]) ||
           (i_acc_wr_en && i_acc_wr_bank == lane_bank[k]));
    end
  end

  // Ready comes from registers only. An append whose possible write meets the accumulation port
  // waits in the skid buffer, and ready stays low until it is placed.
  assign o_app_ready = !skid_valid_r && !flush_r;
  assign app_in_take = i_app_valid && o_app_ready;
  assign app_valid = skid_valid_r || app_in_take;
  assign app = skid_valid_r ? skid_r : i_app;

  // Place the append while neither possible write meets the accumulation port. The wait looks
  // only at the run's position, not at the offered entries.
  assign app_take = app_valid && !(|lane_wait);
  assign lane_valid = app_take ? app.valid : '0;
  assign app_taken = app_index_t'(lane_valid[0]) + app_index_t'(lane_valid[1]);

  // An append that waits is placed later with the same entries at the same position, so the
  // half-row buffer and the first sample can take them at once, without the accumulation port's
  // wait in their enables
  assign lane_offered = app_valid ? app.valid : '0;

  // Step the run position to a sum formed from the register alone, so that the late handshake
  // only selects it
  assign index_plus_two = app_index_r + app_index_t'(2);

  // Write a bank once both halves of its row are known
  always_comb begin
    app_wr      = '0;
    pending_nxt = pending_r;
    for (int k = 0; k < APP_LANES; k++) begin
      if (lane_valid[k]) begin
        if (lane_upper[k]) begin
          app_wr[lane_bank[k]]      = 1'b1;
          pending_nxt[lane_bank[k]] = 1'b0;
        end else begin
          pending_nxt[lane_bank[k]] = 1'b1;
        end
      end
    end
  end

  // Write the rows that hold only lower halves, each bank as soon as the accumulation port
  // leaves it
  assign flush_wr = flush_r ? (pending_r & ~acc_busy) : '0;

  always_comb begin
    flush_nxt = flush_r;
    if (flush_r && ((pending_r & ~flush_wr) == '0)) flush_nxt = 1'b0;
    if (app_take && app.last && (pending_nxt != '0)) flush_nxt = 1'b1;
  end

  // Run position and flush state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      app_index_r <= '0;
      pending_r   <= '0;
      flush_r     <= 1'b0;
    end else begin
      flush_r <= flush_nxt;
      if (app_take && app.last) app_index_r <= '0;
      else if (app_taken == app_index_t'(2)) app_index_r <= index_plus_two;
      else if (app_taken == app_index_t'(1)) app_index_r <= lane_index[1];
      pending_r <= pending_nxt & ~flush_wr;
    end
  end

  // Keep an append that has to wait
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) skid_valid_r <= 1'b0;
    else skid_valid_r <= app_valid && (|lane_wait);
  end

  always_ff @(posedge i_clk) begin
    if (!skid_valid_r) skid_r <= i_app;
  end

  // Keep the lower halves of the row being filled
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < APP_LANES; k++) begin
      if (lane_offered[k] && !lane_upper[k]) begin
        half_row_r[lane_bank[k]] <= app.point[k];
        half_row_addr_r          <= lane_row[k];
      end
    end
  end

  // Capture the first sample as it passes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_point_r <= '0;
    end else begin
      for (int k = 0; k < APP_LANES; k++) begin
        if (lane_offered[k] && lane_index[k] == app_index_t'(i_capture_index)) begin
          start_point_r <= app.point[k];
        end
      end
    end
  end

  assign o_start_point = start_point_r;

  // Form each bank's append or flush word from the run position alone, so that the late
  // handshake selects no data
  always_comb begin
    for (int b = 0; b < STORE_BANKS; b++) begin
      if (flush_r) begin
        app_wr_row[b] = half_row_addr_r;
        app_word[b]   = {filler_entry(), fresh_entry(half_row_r[b])};
      end else if (lane_bank[0] == STORE_BANK_W'(b)) begin
        app_wr_row[b] = lane_row[0];
        app_word[b]   = {fresh_entry(app.point[0]), fresh_entry(half_row_r[b])};
      end else begin
        app_wr_row[b] = lane_row[1];
        app_word[b]   = {fresh_entry(app.point[1]), fresh_entry(half_row_r[b])};
      end
    end
  end

  // Steer each bank: wide port, then accumulation, then appends and flushes
  assign bank_read  = {STORE_BANKS{i_wide_rd_en}} | acc_rd_hit;
  assign bank_write = i_wide_wr_en | acc_wr_hit | app_wr | flush_wr;

  always_comb begin
    for (int b = 0; b < STORE_BANKS; b++) begin
      bank_en[b] = bank_read[b] || bank_write[b];
      bank_we[b] = bank_write[b] && !bank_read[b];
      if (i_wide_rd_en) bank_addr[b] = i_wide_rd_row;
      else if (i_wide_wr_en[b]) bank_addr[b] = i_wide_wr_row;
      else if (acc_rd_hit[b]) bank_addr[b] = i_acc_rd_row;
      else if (acc_wr_hit[b]) bank_addr[b] = i_acc_wr_row;
      else bank_addr[b] = app_wr_row[b];
      if (i_wide_wr_en[b]) bank_wdata[b] = i_wide_wdata[b];
      else if (acc_wr_hit[b]) bank_wdata[b] = i_acc_wdata;
      else bank_wdata[b] = app_word[b];
    end
  end

  // Banks
  for (genvar b = 0; b < STORE_BANKS; b++) begin : g_bank
    ty_ram_sp #(
        .DATA_W(STORE_WORD_W),
        .DEPTH (STORE_ROWS)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(bank_wdata[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // Register the accumulation read's row, because the macros, their read hold and the bank
  // select together leave too little of the cycle for a port between units
  always_ff @(posedge i_clk) begin
    if (i_acc_rd_en) acc_rd_bank_r <= i_acc_rd_bank;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) acc_read_r <= 1'b0;
    else acc_read_r <= i_acc_rd_en;
  end

  assign acc_row = bank_rdata[acc_rd_bank_r];

  always_ff @(posedge i_clk) begin
    if (acc_read_r) acc_rdata_r <= acc_row;
  end

  assign o_acc_rdata  = acc_rdata_r;
  assign o_wide_rdata = bank_rdata;

`ifndef SYNTHESIS
  logic wide_busy;

  assign wide_busy = i_wide_rd_en || (|i_wide_wr_en);

  // Ports keep to their own phases
  a_acc_banks_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_rd_en && i_acc_wr_en |-> i_acc_rd_bank != i_acc_wr_bank);
  a_wide_read_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wide_rd_en && (|i_wide_wr_en)));
  a_wide_not_with_acc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wide_busy && (i_acc_rd_en || i_acc_wr_en)));
  a_wide_not_in_append :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wide_busy && (flush_r || skid_valid_r || pending_r != '0 || app_index_r != '0)));

  // Appends fill from lane 0 and stay in the store
  a_append_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_app_valid |-> i_app.valid != 2'b10);
  a_skid_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      skid_valid_r && (|lane_wait) |=> skid_valid_r && $stable(
      skid_r
  ) && $stable(
      app_index_r
  ));
  a_skid_keeps_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      app_in_take && (|lane_wait) |=> skid_valid_r && skid_r == $past(
      i_app
  ));
  a_skid_from_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skid_valid_r |-> !o_app_ready && !flush_r && $past(
      app_valid && (|lane_wait)
  ));
  a_append_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      app_take |-> {1'b0, app_index_r} + (APP_INDEX_W + 1)'(app_taken) <= (APP_INDEX_W + 1)'(
      MAX_ENTRIES));
  a_no_lost_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((app_wr | flush_wr) & (acc_busy | {STORE_BANKS{wide_busy}})) == '0);

  // A half-row buffer slot is filled once and emptied once
  a_pending_matches_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      !flush_r && app_index_r[HALF_BIT] |-> pending_r == ~((bank_mask_t'(1) << app_index_r[
      STORE_BANK_W-1:0]) - 1'b1));
  a_pending_lower_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      !flush_r && !app_index_r[HALF_BIT] |-> pending_r == (bank_mask_t'(1) << app_index_r[
      STORE_BANK_W-1:0]) - 1'b1);
  a_flush_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop) flush_r |-> app_index_r == '0);
  a_flush_idle_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> !o_app_ready);

  // The accumulation read's row is the bank's word of the read two cycles before, and holds
  a_acc_row_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_read_r |=> o_acc_rdata == $past(
      acc_row
  ));
  a_acc_row_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !acc_read_r && !$isunknown(
      o_acc_rdata
  ) |=> $stable(
      o_acc_rdata
  ));
`endif

endmodule
