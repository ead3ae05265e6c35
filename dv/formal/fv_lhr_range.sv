// Ranging order harness

module fv_lhr_range
  import ty_lhr_pkg::*;
#(
  parameter int unsigned BOUND = 48
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_stop,
  input logic                   i_halted,
  input logic                   i_meta_valid,
  input col_meta_t              i_meta,
  input logic [LANES-1:0]       i_ret_valid,
  input ret_t [LANES-1:0]       i_ret,
  input logic                   i_rec_ready,
  input logic                   i_pick_column,
  input logic                   i_pick_return,
  input logic [CHANNEL_W-1:0]   i_pick_channel
);

  localparam int unsigned SEQ_W = 4;
  localparam int unsigned CNT_W = 8;
  localparam int unsigned FLIGHT_W = 6;
  localparam int unsigned TIME_W = 7;
  localparam int unsigned W1 = RECORD_W / 2;
  localparam int unsigned COL_TAG_LSB = 18;
  localparam int unsigned META_TAG_LSB = 2;

  // Configuration held at zero. The unit reads it only in its arithmetic, which the order of
  // records does not depend on, and the constant lets synthesis leave that arithmetic out.
  localparam cfg_t CFG = '0;

  logic                   meta_ready;
  logic [LANES-1:0]       ret_ready;
  logic                   rec_valid;
  rec_t                   rec;
  cnt_evt_t               cnt;
  logic                   busy;

  // Unit under proof, seen at its ports only
  ty_lhr_range u_dut (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cfg       (CFG),
    .i_stop      (i_stop),
    .i_halted    (i_halted),
    .i_meta_valid(i_meta_valid),
    .o_meta_ready(meta_ready),
    .i_meta      (i_meta),
    .i_ret_valid (i_ret_valid),
    .o_ret_ready (ret_ready),
    .i_ret       (i_ret),
    .o_rec_valid (rec_valid),
    .i_rec_ready (i_rec_ready),
    .o_rec       (rec),
    .o_cnt       (cnt),
    .o_busy      (busy)
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  // Handshakes, and the fields of a record that tell its column and channel
  logic [LANES-1:0]     taken;
  logic [LANES-1:0]     point_taken;
  logic                 end_taken;
  logic [LANES-1:0]     mark_taken;
  logic                 meta_fire;
  logic                 rec_fire;
  logic                 point_out;
  logic                 column_out;
  logic [CHANNEL_W-1:0] out_channel;
  logic [BIN_W-1:0]     out_bin;
  logic [1:0]           out_tag;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      taken[lane]       = i_ret_valid[lane] && ret_ready[lane];
      point_taken[lane] = taken[lane] && !i_ret[lane].end_mark;
      mark_taken[lane]  = taken[lane] && i_ret[lane].end_mark;
    end
  end

  assign end_taken   = mark_taken != '0;
  assign meta_fire   = i_meta_valid && meta_ready;
  assign rec_fire    = rec_valid && i_rec_ready;
  assign point_out   = rec_fire && rec.data[W1+REC_TYPE_LSB+:2] == REC_POINT;
  assign column_out  = rec_fire && rec.data[W1+REC_TYPE_LSB+:2] == REC_COLUMN;
  assign out_channel = rec.data[W1+PT_CHANNEL_LSB+:CHANNEL_W];
  assign out_bin     = rec.data[W1+PT_BIN_LSB+:BIN_W];
  assign out_tag     = rec.data[W1+COL_TAG_LSB+:2];

  // Lanes hold a return and the registers hold the metadata while they wait. A lane's column
  // ends with one end mark, which waits for the other lanes' marks. The end mark leaves every
  // other field zero.
  always_comb begin
    if (!past_valid) assume (!i_rst_n);
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_ret[lane].end_mark) assume (i_ret[lane][$bits(ret_t)-2:0] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (past_valid && i_rst_n && $past(i_rst_n) && !$past(i_stop)) begin
      if ($past(i_meta_valid && !meta_ready)) assume (i_meta_valid && i_meta == $past(i_meta));
      for (int lane = 0; lane < LANES; lane++) begin
        if ($past(i_ret_valid[lane] && !ret_ready[lane])) begin
          assume (i_ret_valid[lane] && i_ret[lane] == $past(i_ret[lane]));
        end
      end
    end
    if (past_valid) assume (i_pick_channel == $past(i_pick_channel));
  end

  // Columns counted at the ports: metadata taken, end marks taken, column records sent
  logic [SEQ_W-1:0] meta_in_r;
  logic [SEQ_W-1:0] ends_r;
  logic [SEQ_W-1:0] cols_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      meta_in_r  <= '0;
      ends_r     <= '0;
      cols_out_r <= '0;
    end else begin
      if (meta_fire) meta_in_r <= meta_in_r + 1'b1;
      if (end_taken) ends_r <= ends_r + 1'b1;
      if (column_out) cols_out_r <= cols_out_r + 1'b1;
    end
  end

  // Track one column, picked freely at its metadata: a slice of its metadata, and the points
  // taken for it and sent before its column record. The slice is bits 3:2 of the drop count,
  // which the column record carries where a point record carries its channel, so the check
  // adds no arithmetic of the point records to the proof. The prover chooses every other
  // column's slice freely, so a column record out of order is seen.
  logic                    col_r;
  logic [SEQ_W-1:0]        col_seq_r;
  logic [1:0]              col_tag_r;
  logic [CNT_W-1:0]        col_taken_r;
  logic [CNT_W-1:0]        col_sent_r;
  logic [2:0]              col_take_n;

  always_comb begin
    col_take_n = '0;
    for (int lane = 0; lane < LANES; lane++) col_take_n = col_take_n + 3'(point_taken[lane]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      col_r <= 1'b0;
    end else if (col_r) begin
      if (ends_r == col_seq_r) col_taken_r <= col_taken_r + CNT_W'(col_take_n);
      if (point_out && cols_out_r == col_seq_r) col_sent_r <= col_sent_r + 1'b1;
      if (column_out && cols_out_r == col_seq_r) col_r <= 1'b0;
    end else if (meta_fire && i_pick_column) begin
      col_r        <= 1'b1;
      col_seq_r    <= meta_in_r;
      col_tag_r    <= i_meta.dropped[META_TAG_LSB+:2];
      col_taken_r  <= '0;
      col_sent_r   <= '0;
    end
  end

  // Track one return of a chosen channel, picked freely when it is taken: bit 0 of its bin, its
  // column, and the returns of its channel still ahead of it. One bit of the bin is enough to
  // see a return lost, repeated or out of order, because the prover chooses the bins of the
  // other returns freely.
  logic                    ret_r;
  logic [BIN_W-1:0]        ret_bin_r;
  logic [SEQ_W-1:0]        ret_seq_r;
  logic [FLIGHT_W-1:0]     ret_ahead_r;
  logic [FLIGHT_W-1:0]     chan_flight_r;
  logic                    chan_take;
  logic [LANE_W-1:0]       pick_lane;
  logic                    chan_out;

  assign pick_lane = i_pick_channel[CHANNEL_W-1-:LANE_W];
  assign chan_take = point_taken[pick_lane] &&
                     i_ret[pick_lane].channel == i_pick_channel[LANE_CH_W-1:0];
  assign chan_out  = point_out && out_channel == i_pick_channel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      chan_flight_r <= '0;
      ret_r         <= 1'b0;
    end else begin
      chan_flight_r <= chan_flight_r + FLIGHT_W'(chan_take) - FLIGHT_W'(chan_out);
      if (ret_r) begin
        if (chan_out && ret_ahead_r == '0) ret_r <= 1'b0;
        else if (chan_out) ret_ahead_r <= ret_ahead_r - 1'b1;
      end else if (chan_take && i_pick_return) begin
        ret_r       <= 1'b1;
        ret_bin_r   <= i_ret[pick_lane].bin;
        ret_seq_r   <= ends_r;
        ret_ahead_r <= chan_flight_r - FLIGHT_W'(chan_out);
      end
    end
  end

`ifdef PROGRESS
  // With the writer ready and no halt or stop, a column record leaves within BOUND cycles of
  // the cycle in which every lane first shows the column's end mark
  logic              wait_r;
  logic [TIME_W-1:0] wait_age_r;
  logic [SEQ_W-1:0]  wait_seq_r;
  logic              all_marks;

  assign all_marks = &(i_ret_valid & {i_ret[3].end_mark, i_ret[2].end_mark, i_ret[1].end_mark,
                                      i_ret[0].end_mark});

  always_comb begin
    assume (i_rec_ready && !i_halted && !i_stop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r     <= 1'b0;
      wait_age_r <= '0;
    end else if (wait_r) begin
      if (column_out && cols_out_r == wait_seq_r) wait_r <= 1'b0;
      else if (wait_age_r != '1) wait_age_r <= wait_age_r + 1'b1;
    end else if (all_marks && meta_in_r != ends_r && !end_taken) begin
      wait_r     <= 1'b1;
      wait_seq_r <= ends_r;
      wait_age_r <= '0;
    end
  end

  p_column_bound :
  assert property (@(posedge i_clk) !i_rst_n || !wait_r || wait_age_r < TIME_W'(BOUND));
`ifndef FORMAL
  s_column_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r |-> wait_age_r < TIME_W'(BOUND));
`endif
`else
  // Properties in the prover's form
  p_marks_together :
  assert property (@(posedge i_clk) !i_rst_n || mark_taken == '0 || mark_taken == '1);
  p_column_known :
  assert property (@(posedge i_clk) !i_rst_n || !column_out || ends_r != cols_out_r);
  p_column_order :
  assert property (@(posedge i_clk) !i_rst_n || !column_out || !col_r || cols_out_r != col_seq_r ||
                   out_tag == col_tag_r);
  p_column_points :
  assert property (@(posedge i_clk) !i_rst_n || !column_out || !col_r || cols_out_r != col_seq_r ||
                   col_sent_r == col_taken_r);
  p_point_known :
  assert property (@(posedge i_clk) !i_rst_n || !chan_out || chan_flight_r != '0);
  p_channel_order :
  assert property (@(posedge i_clk) !i_rst_n || !chan_out || !ret_r || ret_ahead_r != '0 ||
                   (out_bin[0] == ret_bin_r[0] && cols_out_r == ret_seq_r));
`ifndef FORMAL
  // The same properties as concurrent assertions
  s_marks_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_taken == '0 || mark_taken == '1);
  s_column_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) column_out |-> ends_r != cols_out_r);
  s_column_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    column_out && col_r && cols_out_r == col_seq_r |-> out_tag == col_tag_r);
  s_column_points :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    column_out && col_r && cols_out_r == col_seq_r |-> col_sent_r == col_taken_r);
  s_point_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chan_out |-> chan_flight_r != '0);
  s_channel_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chan_out && ret_r && ret_ahead_r == '0 |-> out_bin[0] == ret_bin_r[0] && cols_out_r == ret_seq_r);
`endif
`endif

endmodule
