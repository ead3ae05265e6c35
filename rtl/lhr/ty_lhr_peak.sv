// Tychy-LHR peak detection, one lane

module ty_lhr_peak
  import ty_lhr_pkg::*;
  import ty_lhr_peak_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [         TAPS-1:0][WEIGHT_W-1:0] i_weight,
    input logic [      THR_K_W-1:0]               i_thr_k,
    input logic [  THR_FLOOR_W-1:0]               i_thr_floor,
    input logic [NUM_RETURNS_W-1:0]               i_num_returns,

    input logic i_stop,
    input logic i_halted,

    input  logic                                  i_meta_valid,
    output logic                                  o_meta_ready,
    input  logic [LANE_CHANNELS-1:0][TOTAL_W-1:0] i_total,

    input  logic                   i_word_valid,
    output logic                   o_word_ready,
    input  logic [HIST_WORD_W-1:0] i_word,

    output logic o_ret_valid,
    input  logic i_ret_ready,
    output ret_t o_ret,

    output logic o_busy
);

  // Configuration copies
  logic  [         TAPS-1:0][WEIGHT_W-1:0] weight_r;
  logic  [ WEIGHT_SUM_W-1:0]               weight_sum_r;
  logic  [      THR_K_W-1:0]               thr_k_r;
  logic  [  THR_FLOOR_W-1:0]               thr_floor_r;
  logic  [NUM_RETURNS_W-1:0]               num_returns_r;
  logic                                    halted_r;

  // Pass and word stream
  logic                                    pass_active_r;
  logic  [    HIST_ADDR_W:0]               word_count_r;
  logic                                    words_taken;
  logic  [    LANE_CH_W-1:0]               word_channel;
  logic                                    word_full_r;
  logic  [   WORD_BIN_W-1:0]               word_pos_r;
  logic  [  HIST_ADDR_W-1:0]               word_addr_r;
  logic  [  HIST_WORD_W-1:0]               word_r;
  logic  [      FLUSH_W-1:0]               flush_count_r;
  logic                                    flushing;
  logic                                    meta_take;
  logic                                    word_take;
  logic                                    advance;

  // Line input
  logic                                    shift;
  tag_t                                    tag;
  logic  [      COUNT_W-1:0]               count;

  // Between the parts
  logic  [LANE_CHANNELS-1:0][   THR_W-1:0] thr;
  logic  [LANE_CHANNELS-1:0]               thr_valid;
  logic                                    thr_busy;
  logic                                    cand_valid;
  cand_t                                   cand;
  logic                                    stall;
  logic                                    pass_done;
  logic                                    keep_busy;

  // Copy the configuration, static while the engine is enabled
  always_ff @(posedge i_clk) begin
    weight_r <= i_weight;
    thr_k_r <= i_thr_k;
    thr_floor_r <= i_thr_floor;
    num_returns_r <= i_num_returns;
    weight_sum_r <= WEIGHT_SUM_W'(weight_r[0]) + WEIGHT_SUM_W'(weight_r[1]) +
        WEIGHT_SUM_W'(weight_r[2]) + WEIGHT_SUM_W'(weight_r[3]) + WEIGHT_SUM_W'(weight_r[4]) +
        WEIGHT_SUM_W'(weight_r[5]) + WEIGHT_SUM_W'(weight_r[6]);
  end

  // Register the halt, so the lane stops one cycle after it rises
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) halted_r <= 1'b0;
    else halted_r <= i_halted;
  end

  assign advance = !halted_r && !stall;

  // Take a pass's totals only while the lane holds no pass. The ready comes from registers alone
  // and may be high in reset, where the reset of the pass state wins over a handshake.
  assign o_meta_ready = !pass_active_r && !halted_r && !thr_busy;
  assign meta_take = i_meta_valid && o_meta_ready;

  // Take a word when the held one gives its last bin, once its channel's threshold is ready
  assign words_taken = word_count_r[HIST_ADDR_W];
  assign word_channel = word_count_r[HIST_ADDR_W-1-:LANE_CH_W];
  assign o_word_ready = pass_active_r && !words_taken && advance && thr_valid[word_channel] &&
      (!word_full_r || (word_pos_r == '1));
  assign word_take = i_word_valid && o_word_ready;

  // Push bubbles behind the last bin of the pass to bring out f[1024] of its last channel
  assign flushing = pass_active_r && words_taken && !word_full_r &&
      (flush_count_r != FLUSH_W'(FLUSH_BUBBLES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      pass_active_r <= 1'b0;
      word_count_r  <= '0;
      word_full_r   <= 1'b0;
      word_pos_r    <= '0;
      flush_count_r <= '0;
    end else begin
      if (meta_take) begin
        pass_active_r <= 1'b1;
        word_count_r  <= '0;
        flush_count_r <= '0;
      end else if (pass_done) begin
        pass_active_r <= 1'b0;
      end
      if (word_take) word_count_r <= word_count_r + 1'b1;
      if (advance && word_full_r) begin
        word_pos_r <= word_pos_r + 1'b1;
        if (word_pos_r == '1) word_full_r <= word_take;
      end else if (word_take) begin
        word_full_r <= 1'b1;
        word_pos_r  <= '0;
      end
      if (advance && flushing) flush_count_r <= flush_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_take) begin
      word_r      <= i_word;
      word_addr_r <= word_count_r[HIST_ADDR_W-1:0];
    end
  end

  // Feed the filter one bin or bubble a cycle
  assign shift       = advance && (word_full_r || flushing);
  assign tag.valid   = word_full_r;
  assign tag.channel = word_addr_r[HIST_ADDR_W-1-:LANE_CH_W];
  assign tag.bin     = {word_addr_r[HIST_ADDR_W-LANE_CH_W-1:0], word_pos_r};
  assign count       = word_r[COUNT_W*word_pos_r+:COUNT_W];

  // Thresholds of the four channels, from the totals of the handshake
  ty_lhr_peak_thr u_thr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_stop),
      .i_start     (meta_take),
      .i_total     (i_total),
      .i_weight_sum(weight_sum_r),
      .i_thr_k     (thr_k_r),
      .i_thr_floor (thr_floor_r),
      .o_thr       (thr),
      .o_thr_valid (thr_valid),
      .o_busy      (thr_busy)
  );

  // Matched filter
  ty_lhr_peak_filter u_filter (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_stop),
      .i_advance(advance),
      .i_weight (weight_r),
      .i_shift  (shift),
      .i_tag    (tag),
      .i_count  (count),
      .o_valid  (cand_valid),
      .o_cand   (cand)
  );

  // Peak test, strongest returns and the return FIFO
  ty_lhr_peak_keep u_keep (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_stop),
      .i_advance    (advance),
      .i_halted     (halted_r),
      .i_num_returns(num_returns_r),
      .i_thr        (thr),
      .i_valid      (cand_valid),
      .i_cand       (cand),
      .o_stall      (stall),
      .o_pass_done  (pass_done),
      .o_ret_valid  (o_ret_valid),
      .i_ret_ready  (i_ret_ready),
      .o_ret        (o_ret),
      .o_busy       (keep_busy)
  );

  assign o_busy = pass_active_r || keep_busy;

`ifndef SYNTHESIS
  // The histogram aborts its pass one cycle after the stop, so its last word may be offered
  // in the cycle after the stop, to a lane that holds no pass and takes nothing.
  a_word_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop) i_word_valid && !$past(
      i_stop
  ) |-> pass_active_r && !words_taken);
  a_no_word_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_stop) |-> !o_word_ready);
  a_threshold_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
    cand_valid |-> thr_valid[cand.channel]);
  a_done_after_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
    pass_done |-> words_taken && !word_full_r && !flushing);
  a_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
    i_word_valid && !o_word_ready && pass_active_r |=> i_word_valid && $stable(
      i_word
  ));
`endif

endmodule
