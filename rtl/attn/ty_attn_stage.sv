// Double-buffered K or V row staging

module ty_attn_stage
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
#(
    parameter bit KEEP_OFF = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Gathered rows, up to four a beat
    input  logic     i_beat_valid,
    output logic     o_beat_ready,
    input  kv_beat_t i_beat,

    // Oldest complete query
    output logic                                       o_valid,
    output query_idx_t                                 o_qidx,
    output logic       [STAGE_CNT_W-1:0]               o_count,
    output logic       [      MAX_K-1:0][OFFSET_W-1:0] o_off,

    // Row reads, one bank row of four keys a cycle, data a cycle later
    input  logic                                     i_rd_en,
    input  logic [  STAGE_ROW_W-1:0]                 i_rd_row,
    input  logic [GATHER_POINTS-1:0]                 i_rd_banks,
    input  logic                                     i_rd_done,
    output logic [GATHER_POINTS-1:0][MAX_C-1:0][7:0] o_rows
);

  localparam int unsigned ROW_BITS = MAX_C * 8;

  // Input slice
  logic     beat_valid;
  logic     beat_take;
  logic     slice_ready;
  // verilator lint_off UNUSEDSIGNAL
  // V staging keeps no offsets
  kv_beat_t beat;
  // verilator lint_on UNUSEDSIGNAL

  ty_skid #(
      .DATA_W($bits(kv_beat_t))
  ) u_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_beat_valid),
      .o_ready(slice_ready),
      .i_data (i_beat),
      .o_valid(beat_valid),
      .i_ready(beat_take),
      .o_data (beat)
  );

  // Mirror the slice's held-beat flag for the ready output. The flag itself
  // selects every data bit of the slice, and the output would sit deep in
  // its buffer tree. The copy is kept, because synthesis joins equal flops.
  (* keep *)
  logic held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) held_r <= 1'b0;
    else if (!beat_valid || beat_take) held_r <= 1'b0;
    else if (i_beat_valid && !held_r) held_r <= 1'b1;
  end

  assign o_beat_ready = !held_r;

  // Buffer state
  logic       [ STAGE_BUFS-1:0] full_r;
  logic                         wr_buf_r;
  logic                         rd_buf_r;
  logic                         data_buf_r;
  logic       [STAGE_CNT_W-1:0] wr_count_r;
  logic       [STAGE_CNT_W-1:0] count_r    [STAGE_BUFS];
  query_idx_t                   qidx_r     [STAGE_BUFS];
  logic       [STAGE_CNT_W-1:0] beat_rows;
  logic       [STAGE_CNT_W-1:0] end_count;

  always_comb begin
    beat_rows = '0;
    for (int g = 0; g < GATHER_POINTS; g++) beat_rows = beat_rows + STAGE_CNT_W'(beat.valid[g]);
    end_count = wr_count_r + beat_rows;
  end

  // Take a beat while its buffer is not yet complete
  assign beat_take = beat_valid && !full_r[wr_buf_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      full_r     <= '0;
      wr_buf_r   <= 1'b0;
      rd_buf_r   <= 1'b0;
      wr_count_r <= '0;
    end else begin
      if (beat_take) begin
        wr_count_r <= beat.last ? '0 : end_count;
        if (beat.last) begin
          full_r[wr_buf_r] <= 1'b1;
          wr_buf_r         <= !wr_buf_r;
        end
      end
      if (i_rd_done) begin
        full_r[rd_buf_r] <= 1'b0;
        rd_buf_r         <= !rd_buf_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) data_buf_r <= rd_buf_r;
  end

  // Query fields, not reset
  always_ff @(posedge i_clk) begin
    if (beat_take && beat.last) begin
      count_r[wr_buf_r] <= end_count;
      qidx_r[wr_buf_r]  <= beat.qidx;
    end
  end

  // Rotate the beat so that key j lands in bank j mod 4
  logic [GATHER_POINTS-1:0]                  bank_we;
  logic [GATHER_POINTS-1:0][STAGE_ROW_W-1:0] bank_row;
  logic [GATHER_POINTS-1:0][   ROW_BITS-1:0] bank_data;

  always_comb begin
    for (int b = 0; b < GATHER_POINTS; b++) begin
      logic [1:0] lane;
      lane         = 2'(b) - wr_count_r[1:0];
      bank_we[b]   = beat_take && beat.valid[lane];
      bank_row[b]  = STAGE_ROW_W'((wr_count_r + STAGE_CNT_W'(lane)) >> 2);
      bank_data[b] = beat.row[lane];
    end
  end

  // Offsets of each key, kept for the bias
  if (KEEP_OFF) begin : g_off
    logic [MAX_K-1:0][OFFSET_W-1:0] off_r[STAGE_BUFS];

    always_ff @(posedge i_clk) begin
      for (int b = 0; b < GATHER_POINTS; b++) begin
        if (bank_we[b]) off_r[wr_buf_r][{bank_row[b], 2'(b)}] <= beat.off[2'(b)-wr_count_r[1:0]];
      end
    end

    assign o_off = off_r[rd_buf_r];
  end else begin : g_no_off
    assign o_off = '0;
  end

  // Banks of each buffer
  logic [STAGE_BUFS-1:0][GATHER_POINTS-1:0][ROW_BITS-1:0] rdata;

  for (genvar f = 0; f < STAGE_BUFS; f++) begin : g_buf
    for (genvar b = 0; b < GATHER_POINTS; b++) begin : g_bank
      logic write;
      logic read;

      assign write = bank_we[b] && (wr_buf_r == 1'(f));
      assign read  = i_rd_en && i_rd_banks[b] && (rd_buf_r == 1'(f));

      ty_ram_sp #(
          .DATA_W(ROW_BITS),
          .DEPTH (STAGE_ROWS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (write || read),
          .i_we   (write),
          .i_addr (write ? bank_row[b] : i_rd_row),
          .i_wdata(bank_data[b]),
          .o_rdata(rdata[f][b])
      );

`ifndef SYNTHESIS
      a_one_port :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && read));
`endif
    end
  end

  assign o_rows  = rdata[data_buf_r];
  assign o_valid = full_r[rd_buf_r];
  assign o_qidx  = qidx_r[rd_buf_r];
  assign o_count = count_r[rd_buf_r];

`ifndef SYNTHESIS
  logic       first_r;
  query_idx_t beat_qidx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) first_r <= 1'b1;
    else if (beat_take) first_r <= beat.last;
  end

  always_ff @(posedge i_clk) begin
    if (beat_take) beat_qidx_r <= beat.qidx;
  end

  a_rows_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    beat_valid |-> ((beat.valid + 1'b1) & beat.valid) == '0);
  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    beat_take |-> beat.first == first_r);
  a_one_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    beat_take && !first_r |-> beat.qidx == beat_qidx_r);
  a_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    beat_take |-> end_count <= STAGE_CNT_W'(MAX_K));
  a_ready_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_ready == slice_ready);
  a_done_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_rd_en || i_rd_done) |-> o_valid);
`endif

endmodule
