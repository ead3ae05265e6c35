// Peak test and strongest returns

module ty_lhr_peak_keep
  import ty_lhr_pkg::*;
  import ty_lhr_peak_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_advance,
    input logic i_halted,

    input logic [NUM_RETURNS_W-1:0]            i_num_returns,
    input logic [LANE_CHANNELS-1:0][THR_W-1:0] i_thr,

    input logic  i_valid,
    input cand_t i_cand,

    output logic o_stall,
    output logic o_pass_done,

    output logic o_ret_valid,
    input  logic i_ret_ready,
    output ret_t o_ret,

    output logic o_busy
);

  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(BINS - 1);
  localparam logic [LANE_CH_W-1:0] LAST_CHANNEL = LANE_CH_W'(LANE_CHANNELS - 1);

  // Peak test
  logic                     peak;
  logic                     test_valid_r;
  logic                     test_peak_r;
  cand_t                    test_cand_r;
  logic                     test_last;

  // Strongest peaks of the channel, strongest first
  logic  [     RETURNS-1:0] keep_valid_r;
  cand_t                    keep_r       [RETURNS];
  logic  [     RETURNS-1:0] ahead;
  logic  [     RETURNS-1:0] list_valid;
  cand_t                    list         [RETURNS];
  logic  [     RETURNS-1:0] wanted;
  logic                     handoff;

  // Channel returns waiting for the FIFO
  logic                     out_busy_r;
  logic  [     RETURNS-1:0] out_valid_r;
  cand_t                    out_r        [RETURNS];
  logic                     out_end_r;
  logic  [KEEP_COUNT_W-1:0] out_count_r;
  logic  [KEEP_COUNT_W-1:0] out_sent_r;
  logic  [KEEP_COUNT_W-1:0] out_order    [RETURNS];
  logic  [     RETURNS-1:0] out_pick;
  logic  [   RETURNS_W-1:0] out_rank;
  cand_t                    out_cand;
  logic                     out_last;
  logic                     push;
  ret_t                     push_ret;
  logic                     fifo_ready;
  logic  [ RET_COUNT_W-1:0] fifo_count;

  // Test the candidate against its neighbours and the channel threshold
  assign peak = (i_cand.f_prev < i_cand.f_peak) && (i_cand.f_peak >= i_cand.f_next) &&
      (THR_W'(i_cand.f_peak) > i_thr[i_cand.channel]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      test_valid_r <= 1'b0;
    end else if (i_advance) begin
      test_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      test_peak_r <= peak;
      test_cand_r <= i_cand;
    end
  end

  assign test_last = test_valid_r && (test_cand_r.bin == LAST_BIN);

  // Insert a peak behind every kept entry of equal or greater value. Bins arrive in
  // ascending order, so an equal value always ranks after the one kept earlier.
  always_comb begin
    for (int slot = 0; slot < RETURNS; slot++) begin
      ahead[slot] = keep_valid_r[slot] && (keep_r[slot].f_peak >= test_cand_r.f_peak);
    end
    for (int slot = 0; slot < RETURNS; slot++) begin
      if (!test_peak_r || ahead[slot]) begin
        list[slot]       = keep_r[slot];
        list_valid[slot] = keep_valid_r[slot];
      end else if (slot == 0 || ahead[slot-1]) begin
        list[slot]       = test_cand_r;
        list_valid[slot] = 1'b1;
      end else begin
        list[slot]       = keep_r[slot-1];
        list_valid[slot] = keep_valid_r[slot-1];
      end
    end
    for (int slot = 0; slot < RETURNS; slot++) begin
      wanted[slot] = list_valid[slot] && (slot < int'(i_num_returns));
    end
  end

  // Hand the channel over at its last bin. The stall waits for the previous channel's
  // returns to leave, so a full FIFO holds the lane and no return is lost.
  assign o_stall = test_last && out_busy_r;
  assign handoff = i_advance && test_last;
  assign o_pass_done = handoff && (test_cand_r.channel == LAST_CHANNEL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      keep_valid_r <= '0;
    end else if (i_advance && test_valid_r) begin
      keep_valid_r <= test_last ? '0 : list_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && test_valid_r) begin
      for (int slot = 0; slot < RETURNS; slot++) keep_r[slot] <= list[slot];
    end
  end

  // Send the kept returns in ascending bin order, then the end mark after the last channel
  always_comb begin
    out_pick = '0;
    out_rank = '0;
    out_cand = out_r[0];
    for (int slot = 0; slot < RETURNS; slot++) begin
      out_order[slot] = '0;
      for (int other = 0; other < RETURNS; other++) begin
        if (other != slot && out_valid_r[other] && (out_r[other].bin < out_r[slot].bin)) begin
          out_order[slot] = out_order[slot] + 1'b1;
        end
      end
      out_pick[slot] = out_valid_r[slot] && (out_order[slot] == out_sent_r);
    end
    for (int slot = 0; slot < RETURNS; slot++) begin
      if (out_pick[slot]) begin
        out_rank = RETURNS_W'(slot);
        out_cand = out_r[slot];
      end
    end
  end

  assign push = out_busy_r && !i_halted && fifo_ready;
  assign out_last = out_sent_r == (out_end_r ? out_count_r : out_count_r - 1'b1);

  always_comb begin
    push_ret = '0;
    if (out_sent_r == out_count_r) begin
      push_ret.end_mark = 1'b1;
    end else begin
      push_ret.channel = out_cand.channel;
      push_ret.rank    = out_rank;
      push_ret.bin     = out_cand.bin;
      push_ret.f_prev  = out_cand.f_prev;
      push_ret.f_peak  = out_cand.f_peak;
      push_ret.f_next  = out_cand.f_next;
      push_ret.count   = out_cand.count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_busy_r <= 1'b0;
      out_sent_r <= '0;
    end else if (handoff) begin
      out_busy_r <= (wanted != '0) || (test_cand_r.channel == LAST_CHANNEL);
      out_sent_r <= '0;
    end else if (push) begin
      out_busy_r <= !out_last;
      out_sent_r <= out_sent_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (handoff) begin
      for (int slot = 0; slot < RETURNS; slot++) out_r[slot] <= list[slot];
      out_valid_r <= wanted;
      out_end_r   <= test_cand_r.channel == LAST_CHANNEL;
      out_count_r <= KEEP_COUNT_W'($countones(wanted));
    end
  end

  // Returns to the ranging unit
  ty_fifo #(
      .DATA_W($bits(ret_t)),
      .DEPTH (RET_FIFO_DEPTH)
  ) u_ret_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_clear),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data (push_ret),
      .o_valid(o_ret_valid),
      .i_ready(i_ret_ready),
      .o_data (o_ret),
      .o_count(fifo_count)
  );

  assign o_busy = out_busy_r || (fifo_count != '0);

`ifndef SYNTHESIS
  for (genvar slot = 1; slot < RETURNS; slot++) begin : g_sorted
    a_keep_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      keep_valid_r[slot] |-> keep_valid_r[slot-1] && (keep_r[slot-1].f_peak >= keep_r[slot].f_peak));
  end
  a_push_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && (out_sent_r != out_count_r) |-> $onehot(
      out_pick
  ));
  a_sent_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    out_busy_r |-> out_sent_r <= out_count_r);
  a_end_mark_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    push && push_ret.end_mark |-> out_end_r);
  a_channel_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_advance && test_valid_r && keep_valid_r[0] |-> keep_r[0].channel == test_cand_r.channel);
`endif

endmodule
