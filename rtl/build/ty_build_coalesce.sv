// Slot word write coalescer

module ty_build_coalesce
  import ty_pta_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_flush,
    input logic   i_start,
    input addr_t  i_addr,
    input count_t i_count,

    input  logic        i_word_valid,
    output logic        o_word_ready,
    input  logic [31:0] i_word,

    output logic     o_req_valid,
    input  logic     i_req_ready,
    output wr_req_t  o_req,
    output logic     o_beat_valid,
    input  logic     i_beat_ready,
    output wr_beat_t o_beat,

    output logic o_idle
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned LANES = AXI_DATA_W / WORD_W;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BEAT_LSB = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned BURST_LSB = BEAT_LSB + $clog2(WR_MAX_BEATS);
  localparam int unsigned BEAT_FIFO_DEPTH = WR_MAX_BEATS;
  localparam int unsigned BEAT_CNT_W = $clog2(BEAT_FIFO_DEPTH + 1);
  localparam int unsigned REQ_FIFO_DEPTH = 2;
  localparam int unsigned REQ_CNT_W = $clog2(REQ_FIFO_DEPTH + 1);

  logic     [   COUNT_W-1:0] left_r;
  logic     [    LANE_W-1:0] lane_r;
  addr_t                     beat_addr_r;
  addr_t                     burst_addr_r;
  logic     [ AXI_LEN_W-1:0] burst_beats_r;
  beat_t                     data_r;
  strb_t                     strb_r;

  logic                      take;
  logic                      beat_end;
  logic                      burst_end;
  beat_t                     data_nxt;
  strb_t                     strb_nxt;
  wr_beat_t                  beat_push;
  wr_req_t                   req_push;
  logic                      beat_fifo_ready;
  logic                      req_fifo_ready;
  logic     [BEAT_CNT_W-1:0] beat_count;
  logic     [ REQ_CNT_W-1:0] req_count;

  // Bursts end at every 256-byte boundary, so none crosses 4 KiB
  assign beat_end = (lane_r == LANE_W'(LANES - 1)) || (left_r == COUNT_W'(1));
  assign burst_end = beat_end && ((&beat_addr_r[BURST_LSB-1:BEAT_LSB]) || (left_r == COUNT_W'(1)));

  // Only a word that closes a beat or a burst needs room in the queues
  assign o_word_ready = (left_r != '0) && (beat_fifo_ready || !beat_end) &&
                        (req_fifo_ready || !burst_end);
  assign take = i_word_valid && o_word_ready;

  // Merge the word into its lane
  always_comb begin
    data_nxt = data_r;
    strb_nxt = strb_r;
    data_nxt[lane_r*WORD_W+:WORD_W] = i_word;
    strb_nxt[lane_r*WORD_BYTES+:WORD_BYTES] = '1;
  end

  assign beat_push = '{data: data_nxt, strb: strb_nxt, last: burst_end};
  assign req_push  = '{addr: burst_addr_r, len: burst_beats_r};

  // Word count and lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      left_r <= '0;
      lane_r <= '0;
    end else if (i_start) begin
      left_r <= i_count;
      lane_r <= '0;
    end else if (take) begin
      left_r <= left_r - 1'b1;
      lane_r <= lane_r + 1'b1;
    end
  end

  // Beat and burst assembly
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      beat_addr_r   <= i_addr;
      burst_addr_r  <= i_addr;
      burst_beats_r <= '0;
      strb_r        <= '0;
    end else if (take) begin
      data_r <= data_nxt;
      strb_r <= beat_end ? '0 : strb_nxt;
      if (beat_end) begin
        beat_addr_r   <= beat_addr_r + AXI_ADDR_W'(AXI_BEAT_BYTES);
        burst_beats_r <= burst_end ? '0 : burst_beats_r + 1'b1;
      end
      if (burst_end) burst_addr_r <= beat_addr_r + AXI_ADDR_W'(AXI_BEAT_BYTES);
    end
  end

  // Beats and requests wait in their own queues
  ty_fifo #(
      .DATA_W($bits(wr_beat_t)),
      .DEPTH (BEAT_FIFO_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(take && beat_end),
      .o_ready(beat_fifo_ready),
      .i_data (beat_push),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (o_beat),
      .o_count(beat_count)
  );

  ty_fifo #(
      .DATA_W($bits(wr_req_t)),
      .DEPTH (REQ_FIFO_DEPTH)
  ) u_reqs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(take && burst_end),
      .o_ready(req_fifo_ready),
      .i_data (req_push),
      .o_valid(o_req_valid),
      .i_ready(i_req_ready),
      .o_data (o_req),
      .o_count(req_count)
  );

  assign o_idle = (left_r == '0) && (beat_count == '0) && (req_count == '0);

`ifndef SYNTHESIS
  a_burst_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |-> 32'(o_req.len) < WR_MAX_BEATS);
  a_burst_no_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |-> (32'(o_req.addr[11:BEAT_LSB]) + 32'(o_req.len)) < (4096 / AXI_BEAT_BYTES));
  a_no_word_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
    i_word_valid |-> (left_r != '0));
`endif

endmodule
