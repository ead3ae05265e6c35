// Queue order and occupancy harness

module fv_queue #(
  parameter bit          SKID = 1'b0,
  parameter int unsigned DATA_W = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned CAPACITY = SKID ? 2 : DEPTH,
  localparam int unsigned CNT_W = $clog2(CAPACITY + 1)
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_flush,
  input logic              i_valid,
  input logic [DATA_W-1:0] i_data,
  input logic              i_ready,
  input logic              i_pick
);

  logic              o_ready;
  logic              o_valid;
  logic [DATA_W-1:0] o_data;
  logic [CNT_W-1:0]  o_count;
  logic              push;
  logic              pop;

  // Unit under proof
  if (SKID) begin : g_skid
    ty_skid #(
      .DATA_W(DATA_W)
    ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data)
    );
  end else begin : g_fifo
    ty_fifo #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
    ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count)
    );
  end

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

  // Count words in and out
  logic [CNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Track one word, picked freely, and the number of words ahead of it
  logic              track_r;
  logic [CNT_W-1:0]  ahead_r;
  logic [DATA_W-1:0] track_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      track_r <= 1'b0;
      ahead_r <= '0;
    end else if (track_r) begin
      if (pop && ahead_r == '0) track_r <= 1'b0;
      else if (pop) ahead_r <= ahead_r - 1'b1;
    end else if (push && i_pick) begin
      track_r <= 1'b1;
      ahead_r <= count_r - CNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!track_r && push && i_pick) track_data_r <= i_data;
  end

  // Properties in the prover's form
  p_order :
  assert property (@(posedge i_clk) !i_rst_n || !track_r || ahead_r != '0 ||
                   (o_valid && o_data == track_data_r));
  p_ahead :
  assert property (@(posedge i_clk) !i_rst_n || !track_r || ahead_r < count_r);
  p_ready :
  assert property (@(posedge i_clk) !i_rst_n || o_ready == (count_r != CNT_W'(CAPACITY)));
  p_valid :
  assert property (@(posedge i_clk) !i_rst_n || o_valid == (count_r != '0));
  p_hold :
  assert property (@(posedge i_clk) !past_valid || !i_rst_n || !$past(i_rst_n) || $past(i_flush) ||
                   !$past(o_valid && !i_ready) || (o_valid && o_data == $past(o_data)));

`ifndef FORMAL
  // The same properties as concurrent assertions
  s_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_r && ahead_r == '0 |-> o_valid && o_data == track_data_r);
  s_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_r |-> ahead_r < count_r);
  s_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ready == (count_r != CNT_W'(CAPACITY)));
  s_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (count_r != '0));
  s_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready && !i_flush |=> o_valid && $stable(o_data));
`endif

  // Occupancy port of the FIFO
  if (!SKID) begin : g_count
    p_count :
    assert property (@(posedge i_clk) !i_rst_n || o_count == count_r);
`ifndef FORMAL
    s_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == count_r);
`endif
  end

endmodule
