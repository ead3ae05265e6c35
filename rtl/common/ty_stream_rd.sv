// Burst read stream

module ty_stream_rd
  import ty_pta_pkg::*;
#(
    parameter int unsigned BUF_BEATS = 64,
    parameter int unsigned MAX_BURST = 32,
    parameter int unsigned BEATS_W   = 18
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_flush,
    input logic                i_start,
    input logic                i_stop,
    input addr_t               i_addr,
    input logic  [BEATS_W-1:0] i_beats,

    output logic     o_req_valid,
    input  logic     i_req_ready,
    output rd_req_t  o_req,
    input  logic     i_beat_valid,
    // One ID a stream keeps beats in order, and read errors go to the command processor
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_beat_t i_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic  o_valid,
    input  logic  i_ready,
    output beat_t o_data
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_ROWS = BUF_BEATS / BANKS;
  localparam int unsigned ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned PTR_W = ROW_W + 1;
  localparam int unsigned FILL_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned BEAT_LSB = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned PAGE_BEATS = 1 << (PAGE_LSB - BEAT_LSB);
  // Extra entries keep one read a cycle, since room is judged before the consumer pops
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  logic                    active_r;
  logic    [  BEATS_W-1:0] left_r;
  logic    [   FILL_W-1:0] credit_r;
  logic                    req_valid_r;
  addr_t                   addr_r;
  logic    [AXI_ADDR_W-1:PAGE_LSB] page_next_r;
  rd_req_t                 req_r;
  logic    [    PTR_W-1:0] wr_ptr_r;
  logic    [    PTR_W-1:0] rd_ptr_r;
  logic    [   FILL_W-1:0] stored_r;
  logic                    read_pend_r;
  logic                    read_bank_r;

  logic    [  BEATS_W-1:0] page_room;
  logic    [  BEATS_W-1:0] burst_len;
  logic                    page_end;
  logic                    issue;
  logic                    beat_in;
  logic                    read_go;
  logic                    out_room;
  logic    [OUT_CNT_W-1:0] out_count;
  logic                    out_ready;
  beat_t                   bank_rdata  [BANKS];

  // Burst length, cut at 4 KiB
  always_comb begin
    page_room = BEATS_W'(PAGE_BEATS) - BEATS_W'(addr_r[PAGE_LSB-1:BEAT_LSB]);
    burst_len = BEATS_W'(MAX_BURST);
    if (page_room < burst_len) burst_len = page_room;
    if (left_r < burst_len) burst_len = left_r;
  end

  // A burst never crosses 4 KiB, so the page number steps only when a burst ends on the boundary
  assign page_end = (burst_len == page_room);

  assign issue = active_r && !i_stop && !req_valid_r && (left_r != '0) &&
                 (burst_len <= BEATS_W'(credit_r));

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // Request issue and buffer accounting
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r    <= 1'b0;
      left_r      <= '0;
      credit_r    <= FILL_W'(BUF_BEATS);
      req_valid_r <= 1'b0;
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      stored_r    <= '0;
      read_pend_r <= 1'b0;
    end else if (i_start) begin
      active_r    <= 1'b1;
      left_r      <= i_beats;
      credit_r    <= FILL_W'(BUF_BEATS);
      req_valid_r <= 1'b0;
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      stored_r    <= '0;
      read_pend_r <= 1'b0;
    end else begin
      if (issue) begin
        req_valid_r <= 1'b1;
        left_r      <= left_r - burst_len;
      end else if (i_req_ready) begin
        req_valid_r <= 1'b0;
      end
      credit_r    <= credit_r - (issue ? FILL_W'(burst_len) : '0) + FILL_W'(read_go);
      stored_r    <= stored_r + FILL_W'(beat_in) - FILL_W'(read_go);
      read_pend_r <= read_go;
      if (beat_in) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (read_go) rd_ptr_r <= rd_ptr_r + 1'b1;
    end
  end

  // Next page number precomputed, because a 40-bit add after the burst length misses the clock.
  // Issues are at least two cycles apart, so the increment of the last address is ready in time.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      addr_r      <= i_addr;
      page_next_r <= i_addr[AXI_ADDR_W-1:PAGE_LSB] + 1'b1;
    end else begin
      page_next_r <= addr_r[AXI_ADDR_W-1:PAGE_LSB] + 1'b1;
    end
    if (!i_start && issue) begin
      addr_r[PAGE_LSB-1:0] <= addr_r[PAGE_LSB-1:0] + (PAGE_LSB'(burst_len) << BEAT_LSB);
      if (page_end) addr_r[AXI_ADDR_W-1:PAGE_LSB] <= page_next_r;
      req_r.addr <= addr_r;
      req_r.len  <= AXI_LEN_W'(burst_len - 1'b1);
    end
    req_r.sub_id <= '0;
    if (read_go) read_bank_r <= rd_ptr_r[0];
  end

  // Beat buffer, two banks so that a read loses at most one cycle to a write
  assign beat_in = active_r && i_beat_valid;
  assign out_room = (32'(out_count) + 32'(read_pend_r)) < OUT_DEPTH;
  assign read_go = active_r && (stored_r != '0) && out_room &&
                   !(beat_in && (wr_ptr_r[0] == rd_ptr_r[0]));

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_wr;
    logic bank_rd;

    assign bank_wr = beat_in && (wr_ptr_r[0] == 1'(b));
    assign bank_rd = read_go && (rd_ptr_r[0] == 1'(b));

    ty_ram_sp #(
        .DATA_W(AXI_DATA_W),
        .DEPTH (BANK_ROWS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_wr || bank_rd),
        .i_we   (bank_wr),
        .i_addr (bank_wr ? wr_ptr_r[PTR_W-1:1] : rd_ptr_r[PTR_W-1:1]),
        .i_wdata(i_beat.data),
        .o_rdata(bank_rdata[b])
    );
  end

  // Output queue
  ty_fifo #(
      .DATA_W(AXI_DATA_W),
      .DEPTH (OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush || i_start),
      .i_valid(read_pend_r),
      .o_ready(out_ready),
      .i_data (bank_rdata[read_bank_r]),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(out_count)
  );

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_start)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_req_no_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |-> (32'(o_req.addr[PAGE_LSB-1:BEAT_LSB]) + 32'(o_req.len)) < PAGE_BEATS);
  a_page_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !i_start |-> page_next_r == addr_r[AXI_ADDR_W-1:PAGE_LSB] + 1'b1);
  a_req_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> 32'(o_req.len) < MAX_BURST);
  a_beat_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_in |-> 32'(stored_r) < BUF_BEATS);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(credit_r) + 32'(stored_r) <= BUF_BEATS);
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) read_pend_r |-> out_ready);
`endif

endmodule
