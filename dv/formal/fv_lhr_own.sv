// Histogram buffer ownership harness

module fv_lhr_own
  import ty_lhr_pkg::*;
#(
  parameter  int unsigned BOUND = 4 * HIST_WORDS + 64,
  localparam int unsigned BUF_W = $clog2(BUFFERS)
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_evt_valid,
  input logic [1:0]             i_evt_kind,
  input logic [EVT_DATA_W-1:0]  i_evt_data,
  input logic [CHANNELS-1:0]    i_chan_enable,
  input logic [TDC_W-1:0]       i_gate_start,
  input logic [BIN_SHIFT_W-1:0] i_bin_shift,
  input logic                   i_enable,
  input logic                   i_start,
  input logic                   i_stop,
  input logic                   i_halted,
  input logic                   i_meta_ready,
  input logic [LANES-1:0]       i_word_ready
);

  typedef enum logic [1:0] {
    BUF_FREE  = 2'd0,
    BUF_ACCUM = 2'd1,
    BUF_FULL  = 2'd2,
    BUF_PROC  = 2'd3
  } buf_state_e;

  logic                                 evt_ready;
  logic [LANES-1:0]                     inc_valid;
  logic [BUF_W-1:0]                     inc_buf;
  logic [LANES-1:0][LANE_BIN_W-1:0]     inc_bin;
  logic                                 accum_start;
  logic [BUF_W-1:0]                     accum_buf;
  logic [BUFFERS-1:0]                   accum_idle;
  logic [BUFFERS-1:0][CHANNELS-1:0]     sat;
  logic                                 clear_start;
  logic                                 hist_clearing;
  logic                                 pass_start;
  logic [BUF_W-1:0]                     pass_buf;
  logic                                 pass_abort;
  logic                                 pass_done;
  logic                                 meta_valid;
  col_meta_t                            meta;
  cnt_evt_t                             cnt;
  logic                                 clearing;
  logic                                 busy;
  logic [LANES-1:0]                     word_valid;
  logic [LANES-1:0][HIST_WORD_W-1:0]    word;

  // Units under proof, connected as the top connects them
  ty_lhr_ingest u_ingest (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_evt_valid  (i_evt_valid),
    .o_evt_ready  (evt_ready),
    .i_evt_kind   (i_evt_kind),
    .i_evt_data   (i_evt_data),
    .i_chan_enable(i_chan_enable),
    .i_gate_start (i_gate_start),
    .i_bin_shift  (i_bin_shift),
    .i_enable     (i_enable),
    .i_start      (i_start),
    .i_stop       (i_stop),
    .i_halted     (i_halted),
    .o_inc_valid  (inc_valid),
    .o_inc_buf    (inc_buf),
    .o_inc_bin    (inc_bin),
    .o_accum_start(accum_start),
    .o_accum_buf  (accum_buf),
    .i_accum_idle (accum_idle),
    .i_sat        (sat),
    .o_clear_start(clear_start),
    .i_clearing   (hist_clearing),
    .o_pass_start (pass_start),
    .o_pass_buf   (pass_buf),
    .o_pass_abort (pass_abort),
    .i_pass_done  (pass_done),
    .o_meta_valid (meta_valid),
    .i_meta_ready (i_meta_ready),
    .o_meta       (meta),
    .o_cnt        (cnt),
    .o_clearing   (clearing),
    .o_busy       (busy)
  );

  ty_lhr_hist u_hist (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_inc_valid  (inc_valid),
    .i_inc_buf    (inc_buf),
    .i_inc_bin    (inc_bin),
    .i_accum_start(accum_start),
    .i_accum_buf  (accum_buf),
    .o_accum_idle (accum_idle),
    .o_sat        (sat),
    .i_clear_start(clear_start),
    .o_clearing   (hist_clearing),
    .i_pass_start (pass_start),
    .i_pass_buf   (pass_buf),
    .i_pass_abort (pass_abort),
    .o_pass_done  (pass_done),
    .o_word_valid (word_valid),
    .i_word_ready (i_word_ready),
    .o_word       (word)
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  // Control as the registers give it: start comes in the cycle after ENABLE is set by a write
  // taken while idle, stop in the cycle after it is cleared, and the halt is left only by a start.
  // Two writes are at least two cycles apart, because the second waits for the first response.
  logic enable_r;
  logic enable_rr;
  logic halted_r;
  logic busy_r;

  always_ff @(posedge i_clk) begin
    enable_r  <= i_enable;
    enable_rr <= enable_r;
    halted_r <= i_halted;
    busy_r   <= busy;
  end

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
    if (!i_rst_n) assume (!i_enable && !i_start && !i_stop && !i_halted);
    if (past_valid && i_rst_n) begin
      assume (i_start == (i_enable && !enable_r));
      assume (i_stop == (!i_enable && enable_r));
      if (i_start) assume (!busy_r);
      if (i_enable != enable_r) assume (enable_r == enable_rr);
      if (halted_r && !i_halted) assume (i_start);
      if (i_start) assume (!i_halted);
    end
  end

  // Buffer states and the histogram's view of each buffer
  buf_state_e [BUFFERS-1:0]            state;
  buf_state_e [BUFFERS-1:0]            state_prev_r;
  logic       [BUFFERS-1:0]            in_pass;
  logic       [BUFFERS-1:0]            inc_entering;
  logic       [BUFFERS-1:0]            inc_in_flight;
  logic       [BUFFERS-1:0]            inc_writing;
  logic       [BUFFERS-1:0]            zero_pending;
  logic       [BUFFERS-1:0]            pass_reading;

  // Lane signals of the histogram
  logic [LANES-1:0][BUF_W-1:0]   lane_pass_buf;
  logic [LANES-1:0]              lane_a_valid;
  logic [LANES-1:0][BUF_W-1:0]   lane_a_buf;
  logic [LANES-1:0]              lane_b_valid;
  logic [LANES-1:0][BUF_W-1:0]   lane_b_buf;
  logic [LANES-1:0][BUFFERS-1:0] lane_inc_write;
  logic [LANES-1:0]              lane_zero_valid;
  logic [LANES-1:0]              lane_pass_read;
  logic [LANES-1:0][BUFFERS-1:0] lane_we;
  logic [LANES-1:0][BUFFERS-1:0][HIST_ADDR_W-1:0] lane_waddr;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane_pass_buf[l]   = u_hist.g_lane[l].u_lane.pass_buf_r;
    assign lane_a_valid[l]    = u_hist.g_lane[l].u_lane.a_valid_r;
    assign lane_a_buf[l]      = u_hist.g_lane[l].u_lane.a_buf_r;
    assign lane_b_valid[l]    = u_hist.g_lane[l].u_lane.b_valid_r;
    assign lane_b_buf[l]      = u_hist.g_lane[l].u_lane.b_buf_r;
    assign lane_inc_write[l]  = u_hist.g_lane[l].u_lane.inc_write;
    assign lane_zero_valid[l] = u_hist.g_lane[l].u_lane.zero_valid_r;
    assign lane_pass_read[l]  = u_hist.g_lane[l].u_lane.pass_read;
    assign lane_we[l]         = u_hist.g_lane[l].u_lane.ram_we;
    assign lane_waddr[l]      = u_hist.g_lane[l].u_lane.ram_waddr;
  end

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      state[b]         = buf_state_e'(u_ingest.buf_state_r[b]);
      in_pass[b]       = u_hist.pass_running_r;
      inc_entering[b]  = 1'b0;
      inc_in_flight[b] = 1'b0;
      inc_writing[b]   = 1'b0;
      zero_pending[b]  = 1'b0;
      pass_reading[b]  = 1'b0;
    end
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (lane_pass_buf[l] != BUF_W'(b)) in_pass[b] = 1'b0;
        if (inc_valid[l] && inc_buf == BUF_W'(b)) inc_entering[b] = 1'b1;
        if ((lane_a_valid[l] && lane_a_buf[l] == BUF_W'(b)) ||
            (lane_b_valid[l] && lane_b_buf[l] == BUF_W'(b))) begin
          inc_in_flight[b] = 1'b1;
        end
        if (lane_inc_write[l][b]) inc_writing[b] = 1'b1;
        if (lane_zero_valid[l] && lane_pass_buf[l] == BUF_W'(b)) zero_pending[b] = 1'b1;
        if (lane_pass_read[l] && lane_pass_buf[l] == BUF_W'(b)) pass_reading[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) state_prev_r <= state;

  // Words that may hold a count: set by an increment's write, cleared by a zero of the process
  // pass or of the clear pass, and all set after reset because the RAMs start unknown
  logic [LANES-1:0][BUFFERS-1:0][HIST_WORDS-1:0] dirty_r;
  logic [BUFFERS-1:0]                            buffer_dirty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dirty_r <= '1;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int b = 0; b < BUFFERS; b++) begin
          if (lane_we[l][b]) dirty_r[l][b][lane_waddr[l][b]] <= lane_inc_write[l][b];
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      buffer_dirty[b] = 1'b0;
      for (int l = 0; l < LANES; l++) buffer_dirty[b] = buffer_dirty[b] || (dirty_r[l][b] != '0);
    end
  end


`ifdef PROGRESS
  // The peak lanes take a word at least once every four cycles and the metadata at once, and
  // nothing halts or stops after the first start. A closed column's buffer is then FREE again
  // within BOUND cycles of its close, the scaled process pass allowance of four cycles a word
  // plus 64.
  localparam int unsigned TIME_W = 8;

  logic [LANES-1:0][1:0]          idle_words_r;
  logic [BUFFERS-1:0][TIME_W-1:0] age_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (!i_rst_n || i_word_ready[l]) idle_words_r[l] <= '0;
      else idle_words_r[l] <= idle_words_r[l] + 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n) assume (i_meta_ready && !i_halted && !i_stop);
    for (int l = 0; l < LANES; l++) begin
      if (idle_words_r[l] == 2'd3) assume (i_word_ready[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (!i_rst_n || state[b] == BUF_FREE || state[b] == BUF_ACCUM) age_r[b] <= '0;
      else if (age_r[b] != '1) age_r[b] <= age_r[b] + 1'b1;
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_progress
    p_free_bound :
    assert property (@(posedge i_clk) !i_rst_n || age_r[b] < TIME_W'(BOUND));
`ifndef FORMAL
    s_free_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r[b] < TIME_W'(BOUND));
`endif
  end
`else
  // Properties in the prover's form
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    p_proc_is_pass :
    assert property (@(posedge i_clk) !i_rst_n || (state[b] == BUF_PROC) == in_pass[b]);
    p_inc_accum :
    assert property (@(posedge i_clk) !i_rst_n || !inc_entering[b] || state[b] == BUF_ACCUM ||
                     (state[b] == BUF_FREE && !i_enable));
    p_write_owned :
    assert property (@(posedge i_clk) !i_rst_n || !inc_writing[b] ||
                     (state[b] != BUF_PROC && !pass_reading[b]));
    p_pass_drained :
    assert property (@(posedge i_clk) !i_rst_n || !pass_start || pass_buf != BUF_W'(b) ||
                     (state[b] == BUF_FULL && !inc_entering[b] && !inc_in_flight[b]));
    p_accum_clean :
    assert property (@(posedge i_clk) !past_valid || !i_rst_n || !$past(i_rst_n) ||
                     state[b] != BUF_ACCUM || state_prev_r[b] == BUF_ACCUM ||
                     (!buffer_dirty[b] && !zero_pending[b]));
`ifndef FORMAL
    // The same properties as concurrent assertions
    s_proc_is_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (state[b] == BUF_PROC) == in_pass[b]);
    s_inc_accum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inc_entering[b] |-> state[b] == BUF_ACCUM || (state[b] == BUF_FREE && !i_enable));
    s_write_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inc_writing[b] |-> state[b] != BUF_PROC && !pass_reading[b]);
    s_pass_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_start && pass_buf == BUF_W'(b) |-> state[b] == BUF_FULL && !inc_entering[b] &&
                                              !inc_in_flight[b]);
    s_accum_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state[b] != BUF_ACCUM ##1 state[b] == BUF_ACCUM |-> !buffer_dirty[b] && !zero_pending[b]);
`endif
  end

  p_one_accum :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !(state[0] == BUF_ACCUM && state[1] == BUF_ACCUM));
  p_one_proc :
  assert property (@(posedge i_clk) !i_rst_n || !(state[0] == BUF_PROC && state[1] == BUF_PROC));
`ifndef FORMAL
  s_one_accum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(state[0] == BUF_ACCUM && state[1] == BUF_ACCUM));
  s_one_proc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(state[0] == BUF_PROC && state[1] == BUF_PROC));
`endif
`endif

endmodule
