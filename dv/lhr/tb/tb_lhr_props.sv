// Tychy-LHR proof properties in the top-level tests

// verilator coverage_off
module tb_lhr_props
  import ty_lhr_pkg::*;
#(
  localparam int unsigned BUF_W = $clog2(BUFFERS)
) (
  input logic                                           i_clk,
  input logic                                           i_rst_n,
  input logic                                           i_enable,
  input logic                                           i_start,
  input logic                                           i_stop,
  input logic                                           i_halted,
  input cfg_t                                           i_cfg,
  input logic [RING_INDEX_W-1:0]                        i_rd_index,

  // Ingest, histogram and their hand-over
  input logic [BUFFERS-1:0][1:0]                        i_buf_state,
  input logic [LANES-1:0]                               i_inc_valid,
  input logic [BUF_W-1:0]                               i_inc_buf,
  input logic [LANES-1:0][LANE_BIN_W-1:0]               i_inc_bin,
  input logic                                           i_pass_start,
  input logic [BUF_W-1:0]                               i_pass_buf,
  input logic                                           i_pass_abort,
  input logic                                           i_clear_start,
  input logic                                           i_pass_running,
  input logic                                           i_clear_write,
  input logic [HIST_ADDR_W-1:0]                         i_clear_addr,
  input logic [LANES-1:0][BUF_W-1:0]                    i_lane_pass_buf,
  input logic [LANES-1:0]                               i_lane_a_valid,
  input logic [LANES-1:0][BUF_W-1:0]                    i_lane_a_buf,
  input logic [LANES-1:0]                               i_lane_b_valid,
  input logic [LANES-1:0][BUF_W-1:0]                    i_lane_b_buf,
  input logic [LANES-1:0][BUFFERS-1:0]                  i_lane_inc_write,
  input logic [LANES-1:0]                               i_lane_zero_valid,
  input logic [LANES-1:0]                               i_lane_pass_read,
  input logic [LANES-1:0][BUFFERS-1:0]                  i_lane_we,
  input logic [LANES-1:0][BUFFERS-1:0][HIST_ADDR_W-1:0] i_lane_waddr,
  input logic [LANES-1:0]                               i_word_valid,
  input logic [LANES-1:0]                               i_word_ready,
  input logic [LANES-1:0][HIST_WORD_W-1:0]              i_word,

  // Ranging
  input logic                                           i_meta_valid,
  input logic                                           i_meta_ready,
  input col_meta_t                                      i_meta,
  input logic [LANES-1:0]                               i_ret_valid,
  input logic [LANES-1:0]                               i_ret_ready,
  input ret_t [LANES-1:0]                               i_ret,
  input logic                                           i_rec_valid,
  input logic                                           i_rec_ready,
  input rec_t                                           i_rec,

  // Writer
  input wr_stat_t                                       i_wr_stat,
  input logic                                           i_awvalid,
  input logic                                           i_awready,
  input logic [AXI_ID_W-1:0]                            i_awid,
  input logic [AXI_ADDR_W-1:0]                          i_awaddr,
  input logic [AXI_LEN_W-1:0]                           i_awlen,
  input logic [2:0]                                     i_awsize,
  input logic [1:0]                                     i_awburst,
  input logic                                           i_wvalid,
  input logic                                           i_wready,
  input logic                                           i_wlast,
  input logic                                           i_bvalid,
  input logic                                           i_bready,
  input logic [1:0]                                     i_bresp
);

  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_ACCUM = 2'd1;
  localparam logic [1:0] ST_FULL = 2'd2;
  localparam logic [1:0] ST_PROC = 2'd3;
  localparam int unsigned W1 = RECORD_W / 2;
  localparam int unsigned RANGE_BOUND = 48;
  localparam int unsigned PUBLISH_BOUND = 256;
  localparam int unsigned B_WAIT = 64;

  // Buffer ownership
  logic [BUFFERS-1:0] in_pass;
  logic [BUFFERS-1:0] inc_entering;
  logic [BUFFERS-1:0] inc_in_flight;
  logic [BUFFERS-1:0] inc_writing;
  logic [BUFFERS-1:0] zero_pending;
  logic [BUFFERS-1:0] pass_reading;
  logic [BUFFERS-1:0] buffer_dirty;
  logic [BUFFERS-1:0][1:0] state_prev_r;
  logic [LANES-1:0][BUFFERS-1:0][HIST_WORDS-1:0] dirty_r;

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      in_pass[b]       = i_pass_running;
      inc_entering[b]  = 1'b0;
      inc_in_flight[b] = 1'b0;
      inc_writing[b]   = 1'b0;
      zero_pending[b]  = 1'b0;
      pass_reading[b]  = 1'b0;
      buffer_dirty[b]  = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (i_lane_pass_buf[l] != BUF_W'(b)) in_pass[b] = 1'b0;
        if (i_inc_valid[l] && i_inc_buf == BUF_W'(b)) inc_entering[b] = 1'b1;
        if ((i_lane_a_valid[l] && i_lane_a_buf[l] == BUF_W'(b)) ||
            (i_lane_b_valid[l] && i_lane_b_buf[l] == BUF_W'(b))) begin
          inc_in_flight[b] = 1'b1;
        end
        if (i_lane_inc_write[l][b]) inc_writing[b] = 1'b1;
        if (i_lane_zero_valid[l] && i_lane_pass_buf[l] == BUF_W'(b)) zero_pending[b] = 1'b1;
        if (i_lane_pass_read[l] && i_lane_pass_buf[l] == BUF_W'(b)) pass_reading[b] = 1'b1;
        if (dirty_r[l][b] != '0) buffer_dirty[b] = 1'b1;
      end
    end
  end

  // Mark words that may hold a count, all of them after reset
  always_ff @(posedge i_clk) begin
    state_prev_r <= i_buf_state;
    if (!i_rst_n) begin
      dirty_r <= '1;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int b = 0; b < BUFFERS; b++) begin
          if (i_lane_we[l][b]) dirty_r[l][b][i_lane_waddr[l][b]] <= i_lane_inc_write[l][b];
        end
      end
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    s_proc_is_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_buf_state[b] == ST_PROC) == in_pass[b]);
    s_inc_accum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inc_entering[b] |-> i_buf_state[b] == ST_ACCUM || (i_buf_state[b] == ST_FREE && !i_enable));
    s_write_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inc_writing[b] |-> i_buf_state[b] != ST_PROC && !pass_reading[b]);
    s_pass_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_start && i_pass_buf == BUF_W'(b) |->
        i_buf_state[b] == ST_FULL && !inc_entering[b] && !inc_in_flight[b]);
    s_accum_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_buf_state[b] == ST_ACCUM && state_prev_r[b] != ST_ACCUM |->
        !buffer_dirty[b] && !zero_pending[b]);
  end

  s_one_accum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_buf_state[0] == ST_ACCUM && i_buf_state[1] == ST_ACCUM));
  s_one_proc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_buf_state[0] == ST_PROC && i_buf_state[1] == ST_PROC));

  // Histogram counts: a shadow of every bin, counted at the histogram's input, cleared by the
  // clear pass, moved to a snapshot at the pass start and compared with every word of the pass
  localparam int unsigned LANE_BINS = LANE_CHANNELS * BINS;

  int unsigned              shadow[LANES][BUFFERS][LANE_BINS];
  bit                       known[LANES][BUFFERS][HIST_WORDS];
  int unsigned              snap[LANES][LANE_BINS];
  bit                       snap_known[LANES][HIST_WORDS];
  int unsigned              sent[LANES];
  bit                       snap_live[LANES];
  logic [LANES-1:0]         word_known;
  logic [LANES-1:0]         word_match;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      word_known[l] = snap_live[l] && sent[l] < HIST_WORDS && snap_known[l][sent[l]];
      word_match[l] = 1'b1;
      if (word_known[l]) begin
        for (int j = 0; j < WORD_BINS; j++) begin
          if (int'(i_word[l][j*COUNT_W+:COUNT_W]) != snap[l][sent[l]*WORD_BINS+j]) begin
            word_match[l] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        snap_live[l] = 1'b0;
        for (int b = 0; b < BUFFERS; b++) begin
          for (int w = 0; w < HIST_WORDS; w++) known[l][b][w] = 1'b0;
        end
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (i_word_valid[l] && i_word_ready[l]) sent[l] = sent[l] + 1;
        if (i_clear_start) begin
          for (int b = 0; b < BUFFERS; b++) begin
            for (int w = 0; w < HIST_WORDS; w++) known[l][b][w] = 1'b0;
          end
        end
        if (i_pass_abort) begin
          snap_live[l] = 1'b0;
          for (int b = 0; b < BUFFERS; b++) begin
            if (in_pass[b]) begin
              for (int w = 0; w < HIST_WORDS; w++) known[l][b][w] = 1'b0;
            end
          end
        end
        if (i_clear_write) begin
          for (int b = 0; b < BUFFERS; b++) begin
            known[l][b][i_clear_addr] = 1'b1;
            for (int j = 0; j < WORD_BINS; j++) shadow[l][b][i_clear_addr*WORD_BINS+j] = 0;
          end
        end
        if (i_inc_valid[l] && shadow[l][i_inc_buf][i_inc_bin[l]] < int'(COUNT_MAX)) begin
          shadow[l][i_inc_buf][i_inc_bin[l]] = shadow[l][i_inc_buf][i_inc_bin[l]] + 1;
        end
        if (i_pass_start && !i_pass_abort) begin
          snap_live[l] = 1'b1;
          sent[l] = 0;
          for (int w = 0; w < HIST_WORDS; w++) snap_known[l][w] = known[l][i_pass_buf][w];
          for (int k = 0; k < LANE_BINS; k++) begin
            snap[l][k] = shadow[l][i_pass_buf][k];
            shadow[l][i_pass_buf][k] = 0;
          end
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    s_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word_valid[l] && i_word_ready[l] && word_known[l] |-> word_match[l]);
  end

  logic        all_marks;
  bit          range_wait;
  int unsigned range_age;
  int unsigned range_seq;
  bit          pub_wait;
  int unsigned pub_age;
  logic [RING_INDEX_W-1:0] pub_slot;
  logic [RING_INDEX_W-1:0] rec_count;
  int unsigned b_age;

  // Ranging order: records of every channel in the order their returns were taken, each in its
  // own column, and column records in the order of their metadata with their points before them
  typedef struct packed {
    logic [BIN_W-1:0]     bin;
    logic [RETURNS_W-1:0] rank;
    int unsigned          column;
  } taken_t;

  taken_t          chan_q[CHANNELS][$];
  int unsigned     meta_q[$];
  int unsigned     col_taken[$];
  int unsigned     ends;
  int unsigned     cols_out;
  int unsigned     col_sent;
  logic            rec_fire;
  logic            point_out;
  logic            column_out;
  logic [CHANNEL_W-1:0] out_channel;
  logic            point_ok;
  logic            column_ok;
  logic [LANES-1:0] mark_taken;

  assign rec_fire    = i_rec_valid && i_rec_ready;
  assign point_out   = rec_fire && i_rec.data[W1+REC_TYPE_LSB+:2] == REC_POINT;
  assign column_out  = rec_fire && i_rec.data[W1+REC_TYPE_LSB+:2] == REC_COLUMN;
  assign out_channel = i_rec.data[W1+PT_CHANNEL_LSB+:CHANNEL_W];

  always_comb begin
    for (int l = 0; l < LANES; l++) mark_taken[l] = i_ret_valid[l] && i_ret_ready[l] && i_ret[l].end_mark;
    point_ok = chan_q[out_channel].size() != 0 &&
               chan_q[out_channel][0].bin == i_rec.data[W1+PT_BIN_LSB+:BIN_W] &&
               chan_q[out_channel][0].rank == i_rec.data[W1+PT_RANK_LSB+:RETURNS_W] &&
               chan_q[out_channel][0].column == cols_out;
    column_ok = meta_q.size() != 0 && ends > cols_out &&
                meta_q[0] == int'(i_rec.data[0+:COLUMN_NUM_W]) &&
                col_taken.size() != 0 && col_taken[0] == col_sent &&
                int'(i_rec.data[48+:POINTS_W]) == col_sent;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      for (int c = 0; c < CHANNELS; c++) chan_q[c].delete();
      meta_q.delete();
      col_taken.delete();
      ends       = 0;
      cols_out   = 0;
      col_sent   = 0;
      range_wait = 1'b0;
    end else begin
      if (i_meta_valid && i_meta_ready) meta_q.push_back(int'(i_meta.number));
      while (col_taken.size() <= ends - cols_out) col_taken.push_back(0);
      for (int l = 0; l < LANES; l++) begin
        if (i_ret_valid[l] && i_ret_ready[l] && !i_ret[l].end_mark) begin
          chan_q[{LANE_W'(l), i_ret[l].channel}].push_back('{bin: i_ret[l].bin, rank: i_ret[l].rank,
                                                            column: ends});
          col_taken[ends - cols_out] = col_taken[ends - cols_out] + 1;
        end
      end
      // Ranging wait, dropped by a writer stall or a halt
      if (range_wait) begin
        range_age = range_age + 1;
        if (column_out && cols_out == range_seq) range_wait = 1'b0;
        if (!i_rec_ready || i_halted) range_wait = 1'b0;
      end else if (all_marks && !i_halted && i_rec_ready) begin
        range_wait = 1'b1;
        range_age  = 0;
        range_seq  = ends;
      end

      if (mark_taken != '0) ends = ends + 1;
      if (point_out) begin
        if (chan_q[out_channel].size() != 0) void'(chan_q[out_channel].pop_front());
        col_sent = col_sent + 1;
      end
      if (column_out) begin
        if (meta_q.size() != 0) void'(meta_q.pop_front());
        if (col_taken.size() != 0) void'(col_taken.pop_front());
        cols_out = cols_out + 1;
        col_sent = 0;
      end
    end
  end

  s_marks_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_taken == '0 || mark_taken == '1);
  s_channel_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop) point_out |-> point_ok);
  s_column_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop) column_out |-> column_ok);

  // Ring writer: bursts taken and not answered, the published index the specification defines,
  // and the position of the W beats
  int unsigned                queue[$];
  int unsigned                w_done;
  int unsigned                w_beat;
  logic [RING_INDEX_W-1:0]    pub;
  logic [RING_INDEX_W-1:0]    pub_seen_r;
  logic [RING_INDEX_W-1:0]    issued;
  logic [RING_INDEX_W-1:0]    lost_records;
  bit                         frozen;
  logic [RING_INDEX_W-1:0]    ring_slots;
  logic [RING_INDEX_W-1:0]    size_mask;
  logic [RING_INDEX_W-1:0]    aw_records;
  logic                       aw_fire;
  logic                       w_fire;
  logic                       b_fire;
  logic                       w_last_ok;
  logic                       w_known;

  assign aw_fire    = i_awvalid && i_awready;
  assign w_fire     = i_wvalid && i_wready;
  assign b_fire     = i_bvalid && i_bready;
  assign aw_records = RING_INDEX_W'((i_awlen + 1) >> 1);
  assign ring_slots = RING_INDEX_W'(1) << i_cfg.ring_size;
  assign size_mask  = ring_slots - 1'b1;

  always_comb begin
    w_known   = w_done < queue.size();
    w_last_ok = w_known && (i_wlast == (w_beat + 1 == 2 * queue[w_done]));
  end

  // Publish from the burst at the head before the response pops it. Both steps stay in one block,
  // because simulators order two blocks on one edge differently.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      pub        <= '0;
      pub_seen_r <= '0;
      frozen     <= 1'b0;
      issued     <= '0;
    end else begin
      if (b_fire && !frozen && queue.size() != 0) begin
        if (i_bresp == RESP_OKAY) pub <= pub + RING_INDEX_W'(queue[0]);
        else frozen <= 1'b1;
      end
      pub_seen_r <= pub;
      if (aw_fire) issued <= issued + aw_records;
    end

    if (!i_rst_n) begin
      queue.delete();
      w_done = 0;
      w_beat = 0;
      b_age <= 0;
    end else begin
      b_age <= (w_done != 0 && !b_fire) ? b_age + 1 : 0;
      if (w_fire && w_known) begin
        if (w_beat + 1 == 2 * queue[w_done]) begin
          w_done = w_done + 1;
          w_beat = 0;
        end else begin
          w_beat = w_beat + 1;
        end
      end
      if (b_fire && queue.size() != 0) begin
        void'(queue.pop_front());
        if (w_done != 0) w_done = w_done - 1;
      end
      if (aw_fire) queue.push_back(int'(aw_records));
    end
  end

  s_published :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_stat.wr_index == pub_seen_r);
  s_pub_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issued - i_wr_stat.wr_index <= RING_INDEX_W'(AXI_OUTSTANDING * BURST_RECORDS));
  s_pub_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_start |-> i_wr_stat.wr_index - i_rd_index <= ring_slots);
  s_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> issued + aw_records - i_rd_index <= ring_slots);
  s_aw_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> i_awaddr == {i_cfg.ring_base, PAGE_SHIFT'(0)} +
                              AXI_ADDR_W'({issued & size_mask, 4'd0}));
  s_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> 13'(i_awaddr[PAGE_SHIFT-1:0]) + 13'({i_awlen, 3'd0}) + 13'd8 <= 13'(4096));
  s_aw_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> i_awlen[0] && i_awlen < AXI_LEN_W'(AXI_MAX_BEATS) && i_awid == '0 &&
                  i_awsize == 3'd3 && i_awburst == 2'b01);
  s_aw_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> queue.size() < AXI_OUTSTANDING);
  s_w_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid |-> w_known);
  s_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid |-> w_last_ok);
  s_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue.size() != 0 |-> i_wr_stat.busy);

  // Progress. Ranging sends a column record within RANGE_BOUND cycles of all four end marks
  // showing, and the writer publishes a column record within PUBLISH_BOUND cycles of taking
  // it. A wait is checked only while its conditions hold throughout: the writer ready for
  // ranging, and for the writer no halt or stop, no cycle with the ring full, and every
  // response within B_WAIT cycles of the burst's last beat.

  assign all_marks = &(i_ret_valid & {i_ret[3].end_mark, i_ret[2].end_mark, i_ret[1].end_mark,
                                      i_ret[0].end_mark});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop || i_start) begin
      pub_wait  = 1'b0;
      rec_count = '0;
    end else begin
      // Writer wait, dropped when the ring fills, the block halts or memory answers late
      if (pub_wait) begin
        pub_age = pub_age + 1;
        if (i_wr_stat.wr_index - pub_slot - 1'b1 < rec_count - pub_slot) pub_wait = 1'b0;
        if (i_halted || b_age > B_WAIT || issued + 16 - i_rd_index > ring_slots) pub_wait = 1'b0;
      end
      if (i_rec_valid && i_rec_ready) begin
        if (!pub_wait && i_rec.column && !i_halted) begin
          pub_wait = 1'b1;
          pub_age  = 0;
          pub_slot = rec_count;
        end
        rec_count = rec_count + 1'b1;
      end
    end
  end

  s_range_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_wait |-> range_age < RANGE_BOUND);
  s_publish_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pub_wait |-> pub_age < PUBLISH_BOUND);

endmodule

// Attach the properties to the block under test
bind ty_lhr_top tb_lhr_props u_props (
  .i_clk            (i_clk),
  .i_rst_n          (i_rst_n),
  .i_enable         (enable),
  .i_start          (start),
  .i_stop           (stop),
  .i_halted         (halted),
  .i_cfg            (cfg),
  .i_rd_index       (rd_index),
  .i_buf_state      (u_ingest.buf_state_r),
  .i_inc_valid      (inc_valid),
  .i_inc_buf        (inc_buf),
  .i_inc_bin        (inc_bin),
  .i_pass_start     (pass_start),
  .i_pass_buf       (pass_buf),
  .i_pass_abort     (pass_abort),
  .i_clear_start    (clear_start),
  .i_pass_running   (u_hist.pass_running_r),
  .i_clear_write    (u_hist.clear_active_r),
  .i_clear_addr     (u_hist.clear_addr_r),
  .i_lane_pass_buf  ({u_hist.g_lane[3].u_lane.pass_buf_r, u_hist.g_lane[2].u_lane.pass_buf_r,
                      u_hist.g_lane[1].u_lane.pass_buf_r, u_hist.g_lane[0].u_lane.pass_buf_r}),
  .i_lane_a_valid   ({u_hist.g_lane[3].u_lane.a_valid_r, u_hist.g_lane[2].u_lane.a_valid_r,
                      u_hist.g_lane[1].u_lane.a_valid_r, u_hist.g_lane[0].u_lane.a_valid_r}),
  .i_lane_a_buf     ({u_hist.g_lane[3].u_lane.a_buf_r, u_hist.g_lane[2].u_lane.a_buf_r,
                      u_hist.g_lane[1].u_lane.a_buf_r, u_hist.g_lane[0].u_lane.a_buf_r}),
  .i_lane_b_valid   ({u_hist.g_lane[3].u_lane.b_valid_r, u_hist.g_lane[2].u_lane.b_valid_r,
                      u_hist.g_lane[1].u_lane.b_valid_r, u_hist.g_lane[0].u_lane.b_valid_r}),
  .i_lane_b_buf     ({u_hist.g_lane[3].u_lane.b_buf_r, u_hist.g_lane[2].u_lane.b_buf_r,
                      u_hist.g_lane[1].u_lane.b_buf_r, u_hist.g_lane[0].u_lane.b_buf_r}),
  .i_lane_inc_write ({u_hist.g_lane[3].u_lane.inc_write, u_hist.g_lane[2].u_lane.inc_write,
                      u_hist.g_lane[1].u_lane.inc_write, u_hist.g_lane[0].u_lane.inc_write}),
  .i_lane_zero_valid({u_hist.g_lane[3].u_lane.zero_valid_r, u_hist.g_lane[2].u_lane.zero_valid_r,
                      u_hist.g_lane[1].u_lane.zero_valid_r, u_hist.g_lane[0].u_lane.zero_valid_r}),
  .i_lane_pass_read ({u_hist.g_lane[3].u_lane.pass_read, u_hist.g_lane[2].u_lane.pass_read,
                      u_hist.g_lane[1].u_lane.pass_read, u_hist.g_lane[0].u_lane.pass_read}),
  .i_lane_we        ({u_hist.g_lane[3].u_lane.ram_we, u_hist.g_lane[2].u_lane.ram_we,
                      u_hist.g_lane[1].u_lane.ram_we, u_hist.g_lane[0].u_lane.ram_we}),
  .i_lane_waddr     ({u_hist.g_lane[3].u_lane.ram_waddr, u_hist.g_lane[2].u_lane.ram_waddr,
                      u_hist.g_lane[1].u_lane.ram_waddr, u_hist.g_lane[0].u_lane.ram_waddr}),
  .i_word_valid     (word_valid),
  .i_word_ready     (word_ready),
  .i_word           (word),
  .i_meta_valid     (meta_valid),
  .i_meta_ready     (meta_ready),
  .i_meta           (meta),
  .i_ret_valid      (ret_valid),
  .i_ret_ready      (ret_ready),
  .i_ret            (ret),
  .i_rec_valid      (rec_valid),
  .i_rec_ready      (rec_ready),
  .i_rec            (rec),
  .i_wr_stat        (wr_stat),
  .i_awvalid        (o_m_axi_awvalid),
  .i_awready        (i_m_axi_awready),
  .i_awid           (o_m_axi_awid),
  .i_awaddr         (o_m_axi_awaddr),
  .i_awlen          (o_m_axi_awlen),
  .i_awsize         (o_m_axi_awsize),
  .i_awburst        (o_m_axi_awburst),
  .i_wvalid         (o_m_axi_wvalid),
  .i_wready         (i_m_axi_wready),
  .i_wlast          (o_m_axi_wlast),
  .i_bvalid         (i_m_axi_bvalid),
  .i_bready         (o_m_axi_bready),
  .i_bresp          (i_m_axi_bresp)
);
