// Ranging unit

module ty_lhr_range
  import ty_lhr_pkg::*;
  import ty_lhr_range_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Ranging reads the gate, the scale, the shift and the channel table only
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic i_stop,
    input logic i_halted,

    input  logic      i_meta_valid,
    output logic      o_meta_ready,
    input  col_meta_t i_meta,

    input  logic [LANES-1:0] i_ret_valid,
    output logic [LANES-1:0] o_ret_ready,
    input  ret_t [LANES-1:0] i_ret,

    output logic o_rec_valid,
    input  logic i_rec_ready,
    output rec_t o_rec,

    output cnt_evt_t o_cnt,
    output logic     o_busy
);

  localparam int unsigned META_DEPTH = 4;
  localparam int unsigned META_CNT_W = $clog2(META_DEPTH + 1);
  localparam int unsigned INTENSITY_DIFF_W = INTENSITY_W + 1;

  // Metadata queue, whose head is the column being ranged
  logic                                                   meta_ready;
  logic                                                   meta_valid;
  col_meta_t                                              meta;
  logic                                                   meta_pop;
  logic        [      META_CNT_W-1:0]                     meta_count;

  // Lane arbitration
  logic        [           LANES-1:0]                     held_r;
  logic        [           LANES-1:0]                     end_mark_r;
  logic        [           LANES-1:0]                     eligible;
  logic                                                   all_end;
  logic        [          LANE_W-1:0]                     grant_lane;
  logic                                                   can_take;
  logic                                                   take_point;
  logic                                                   take_end;
  logic        [          LANE_W-1:0]                     turn_r;
  logic                                                   closing_r;
  logic        [     POINT_CNT_W-1:0]                     points_r;

  // Channel table columns
  logic        [        CHANNELS-1:0][RANGE_OFFSET_W-1:0] range_offset;
  logic        [        CHANNELS-1:0][          AZ_W-1:0] az_offset;
  logic        [        CHANNELS-1:0][        TRIG_W-1:0] cos_el;
  logic        [        CHANNELS-1:0][        TRIG_W-1:0] sin_el;

  // Enables of the four segments
  logic                                                   halted_r;
  logic                                                   front_advance;
  logic                                                   div_advance;
  logic                                                   tof_advance;
  logic                                                   coord_advance;

  // Front stages: the taken return, then p and q
  ret_t                                                   take_nxt;
  logic                                                   take_valid_r;
  ret_t                                                   take_ret_r;
  logic        [          LANE_W-1:0]                     take_lane_r;
  logic                                                   diff_valid_r;
  ret_side_t                                              diff_side_r;
  logic        [          FILT_W-1:0]                     p_r;
  logic        [          FILT_W-1:0]                     q_r;

  // Segment buffers: dividend and divisor, u, and the range
  div_in_t                                                div_in_nxt;
  logic                                                   div_valid;
  div_in_t                                                div_in;
  logic                                                   tof_valid;
  tof_side_t                                              tof_in;
  logic                                                   coord_valid;
  coord_in_t                                              coord_in_nxt;
  coord_in_t                                              coord_in;

  // Divider, range and coordinates
  logic                                                   sub_valid;
  logic        [        SUBBIN_W-1:0]                     subbin;
  ret_side_t                                              sub_side;
  tof_side_t                                              tof_side_in;
  logic                                                   range_valid;
  logic        [         RANGE_W-1:0]                     range;
  logic                                                   range_clip;
  tof_side_t                                              range_side;
  logic                                                   point_valid;
  logic        [         COORD_W-1:0]                     x;
  logic        [         COORD_W-1:0]                     y;
  logic        [         COORD_W-1:0]                     z;
  logic                                                   coord_clip;
  coord_side_t                                            point_side;
  logic                                                   div_busy;
  logic                                                   tof_busy;
  logic                                                   coord_busy;

  // Records
  logic        [       AMBIENT_W-1:0]                     ambient;
  logic        [INTENSITY_DIFF_W-1:0]                     intensity_diff;
  logic        [     INTENSITY_W-1:0]                     intensity;
  logic        [          WORD_W-1:0]                     point_word0;
  logic        [          WORD_W-1:0]                     point_word1;
  logic        [          WORD_W-1:0]                     column_word0;
  logic        [          WORD_W-1:0]                     column_word1;
  rec_t                                                   rec_nxt;
  logic                                                   out_ready;
  logic                                                   point_r;

  ty_fifo #(
      .DATA_W($bits(col_meta_t)),
      .DEPTH (META_DEPTH)
  ) u_meta_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_stop),
      .i_valid(i_meta_valid),
      .o_ready(meta_ready),
      .i_data (i_meta),
      .o_valid(meta_valid),
      .i_ready(meta_pop),
      .o_data (meta),
      .o_count(meta_count)
  );

  // The ready may be high in reset, where the reset of the queue wins over a push
  assign o_meta_ready = meta_ready;

  // Split the channel table
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      range_offset[channel] = i_cfg.chan[channel].range_offset;
      az_offset[channel]    = i_cfg.chan[channel].az_offset;
      cos_el[channel]       = i_cfg.chan[channel].cos_el;
      sin_el[channel]       = i_cfg.chan[channel].sin_el;
    end
  end

  // Register the halt, which holds the output buffer's input and the take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) halted_r <= 1'b0;
    else halted_r <= i_halted;
  end

  // Move the last segment while the output buffer has room and the halt is low, and every other
  // segment while the skid buffer behind it has room. Each enable then starts at the full flag of
  // one buffer, which keeps its fan-out near a thousand registers at most.
  assign coord_advance = out_ready && !halted_r;

  // Note the lane heads that wait. A head offered and not taken is held into the next cycle, so
  // the take is chosen from registers alone and the readies follow no input. A lane served in
  // one cycle is known again one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      held_r <= '0;
    end else begin
      held_r <= i_ret_valid & ~o_ret_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) end_mark_r[lane] <= i_ret[lane].end_mark;
  end

  assign eligible = held_r & ~end_mark_r;
  assign all_end  = &(held_r & end_mark_r);

  // Pick the first lane with a return, counting from the lane whose turn it is
  always_comb begin
    grant_lane = turn_r;
    for (int step = LANES - 1; step >= 0; step--) begin
      if (eligible[turn_r+LANE_W'(step)]) grant_lane = turn_r + LANE_W'(step);
    end
  end

  // Take nothing of the next column until the previous column record has left the pipeline,
  // because the azimuth code and both records read the column's azimuth, totals and mask at the
  // queue head.
  assign can_take   = front_advance && !halted_r && meta_valid && !closing_r;
  assign take_point = can_take && (eligible != '0);
  assign take_end   = can_take && all_end;

  always_comb begin
    o_ret_ready = '0;
    if (take_point) o_ret_ready[grant_lane] = 1'b1;
    if (take_end) o_ret_ready = '1;
  end

  // Turn, column close and the column's point count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      turn_r    <= '0;
      closing_r <= 1'b0;
      points_r  <= '0;
    end else begin
      if (take_point) turn_r <= grant_lane + 1'b1;
      if (take_end) closing_r <= 1'b1;
      else if (meta_pop) closing_r <= 1'b0;
      if (take_point) points_r <= points_r + 1'b1;
      else if (meta_pop) points_r <= '0;
    end
  end

  // Front stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      take_valid_r <= 1'b0;
      diff_valid_r <= 1'b0;
    end else if (front_advance) begin
      take_valid_r <= take_point || take_end;
      diff_valid_r <= take_valid_r;
    end
  end

  // Register the taken return, marked as a column token when the end marks go
  always_comb begin
    take_nxt          = i_ret[grant_lane];
    take_nxt.end_mark = take_end;
  end

  always_ff @(posedge i_clk) begin
    if (front_advance) begin
      take_ret_r  <= take_nxt;
      take_lane_r <= grant_lane;
    end
  end

  // Compute p and q, zero for a column token
  always_ff @(posedge i_clk) begin
    if (front_advance) begin
      diff_side_r.column  <= take_ret_r.end_mark;
      diff_side_r.channel <= {take_lane_r, take_ret_r.channel};
      diff_side_r.rank    <= take_ret_r.rank;
      diff_side_r.bin     <= take_ret_r.bin;
      diff_side_r.count   <= take_ret_r.count;
      p_r                 <= take_ret_r.end_mark ? '0 : take_ret_r.f_peak - take_ret_r.f_prev;
      q_r                 <= take_ret_r.end_mark ? '0 : take_ret_r.f_peak - take_ret_r.f_next;
    end
  end

  // Dividend 129 p + q and divisor 2 p + 2 q
  assign div_in_nxt.side     = diff_side_r;
  assign div_in_nxt.dividend = (DIV_NUM_W'(p_r) << 7) + DIV_NUM_W'(p_r) + DIV_NUM_W'(q_r);
  assign div_in_nxt.divisor  = (DIV_DEN_W'(p_r) + DIV_DEN_W'(q_r)) << 1;

  ty_skid #(
      .DATA_W($bits(div_in_t))
  ) u_div_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_stop),
      .i_valid(diff_valid_r),
      .o_ready(front_advance),
      .i_data (div_in_nxt),
      .o_valid(div_valid),
      .i_ready(div_advance),
      .o_data (div_in)
  );

  ty_lhr_range_div #(
      .DIVIDEND_W(DIV_NUM_W),
      .DIVISOR_W (DIV_DEN_W),
      .QUOTIENT_W(SUBBIN_W),
      .SIDE_W    ($bits(ret_side_t))
  ) u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_stop),
      .i_advance (div_advance),
      .i_valid   (div_valid),
      .i_dividend(div_in.dividend),
      .i_divisor (div_in.divisor),
      .i_side    (div_in.side),
      .o_valid   (sub_valid),
      .o_quotient(subbin),
      .o_side    (sub_side),
      .o_busy    (div_busy)
  );

  assign tof_side_in = '{ret: sub_side, subbin: subbin};

  ty_skid #(
      .DATA_W($bits(tof_side_t))
  ) u_tof_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_stop),
      .i_valid(sub_valid),
      .o_ready(div_advance),
      .i_data (tof_side_in),
      .o_valid(tof_valid),
      .i_ready(tof_advance),
      .o_data (tof_in)
  );

  ty_lhr_range_tof #(
      .SIDE_W($bits(tof_side_t))
  ) u_tof (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_stop),
      .i_advance     (tof_advance),
      .i_gate_start  (i_cfg.gate_start),
      .i_bin_shift   (i_cfg.bin_shift),
      .i_range_scale (i_cfg.range_scale),
      .i_range_offset(range_offset),
      .i_valid       (tof_valid),
      .i_bin         (tof_in.ret.bin),
      .i_subbin      (tof_in.subbin),
      .i_channel     (tof_in.ret.channel),
      .i_side        (tof_in),
      .o_valid       (range_valid),
      .o_range       (range),
      .o_range_clip  (range_clip),
      .o_side        (range_side),
      .o_busy        (tof_busy)
  );

  // Add the channel's azimuth offset to the column azimuth ahead of the buffer, which keeps the
  // offset's select and the add off the coordinate stages' enable.
  assign coord_in_nxt.side    = '{tof: range_side, range: range, range_clip: range_clip};
  assign coord_in_nxt.azimuth = meta.azimuth + az_offset[range_side.ret.channel];

  ty_skid #(
      .DATA_W($bits(coord_in_t))
  ) u_coord_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_stop),
      .i_valid(range_valid),
      .o_ready(tof_advance),
      .i_data (coord_in_nxt),
      .o_valid(coord_valid),
      .i_ready(coord_advance),
      .o_data (coord_in)
  );

  ty_lhr_range_coord #(
      .SIDE_W($bits(coord_side_t))
  ) u_coord (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_stop),
      .i_advance  (coord_advance),
      .i_out_shift(i_cfg.out_shift),
      .i_cos_el   (cos_el),
      .i_sin_el   (sin_el),
      .i_azimuth  (coord_in.azimuth),
      .i_valid    (coord_valid),
      .i_range    (coord_in.side.range),
      .i_channel  (coord_in.side.tof.ret.channel),
      .i_side     (coord_in.side),
      .o_valid    (point_valid),
      .o_x        (x),
      .o_y        (y),
      .o_z        (z),
      .o_clip     (coord_clip),
      .o_side     (point_side),
      .o_busy     (coord_busy)
  );

  // Intensity max(0, (h << 6) - a), with a = total >> 4 of the channel
  assign ambient = AMBIENT_W'(meta.total[point_side.tof.ret.channel] >> AMBIENT_SHIFT);
  assign intensity_diff = (INTENSITY_DIFF_W'(point_side.tof.ret.count) << SUBBIN_FRAC)
                        - INTENSITY_DIFF_W'(ambient);
  assign intensity = intensity_diff[INTENSITY_DIFF_W-1] ? '0 : intensity_diff[INTENSITY_W-1:0];

  // Pack the point record
  always_comb begin
    point_word0 = '0;
    point_word0[PT_X_LSB+:COORD_W] = x;
    point_word0[PT_Y_LSB+:COORD_W] = y;
    point_word0[PT_Z_LSB+:COORD_W] = z;
    point_word0[PT_INTENSITY_LSB+:INTENSITY_W] = intensity;

    point_word1 = '0;
    point_word1[PT_RANGE_LSB+:RANGE_W] = point_side.range;
    point_word1[PT_CHANNEL_LSB+:CHANNEL_W] = point_side.tof.ret.channel;
    point_word1[PT_RANK_LSB+:RETURNS_W] = point_side.tof.ret.rank;
    point_word1[PT_AMBIENT_LSB+:AMBIENT_W] = ambient;
    point_word1[PT_BIN_LSB+:BIN_W] = point_side.tof.ret.bin;
    point_word1[PT_SUBBIN_LSB+:SUBBIN_W] = point_side.tof.subbin;
    point_word1[PT_SAT_BIT] = meta.saturated[point_side.tof.ret.channel];
    point_word1[PT_RANGE_CLIP_BIT] = point_side.range_clip;
    point_word1[PT_COORD_CLIP_BIT] = coord_clip;
    point_word1[REC_TYPE_LSB+:2] = REC_POINT;
  end

  // Pack the column record
  always_comb begin
    column_word0 = '0;
    column_word0[COL_NUMBER_LSB+:COLUMN_NUM_W] = meta.number;
    column_word0[COL_AZIMUTH_LSB+:AZ_W] = meta.azimuth;
    column_word0[COL_SHOTS_LSB+:SHOT_W] = meta.shots;
    column_word0[COL_POINTS_LSB+:POINTS_W] = points_r;

    column_word1 = '0;
    column_word1[COL_SATURATED_LSB+:CHANNELS] = meta.saturated;
    column_word1[COL_DROPPED_LSB+:DROP_W] = meta.dropped;
    column_word1[REC_TYPE_LSB+:2] = REC_COLUMN;
  end

  assign rec_nxt.column = point_side.tof.ret.column;
  assign rec_nxt.data = point_side.tof.ret.column ? {column_word1, column_word0}
                                                  : {point_word1, point_word0};

  // The column record leaves behind the column's last point and frees the queue head
  assign meta_pop = point_valid && point_side.tof.ret.column && coord_advance;

  ty_skid #(
      .DATA_W($bits(rec_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_stop),
      .i_valid(point_valid && !halted_r),
      .o_ready(out_ready),
      .i_data (rec_nxt),
      .o_valid(o_rec_valid),
      .i_ready(i_rec_ready),
      .o_data (o_rec)
  );

  // Register the point pulse, one cycle after the writer takes the record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) point_r <= 1'b0;
    else point_r <= o_rec_valid && i_rec_ready && !o_rec.column;
  end

  always_comb begin
    o_cnt       = '0;
    o_cnt.point = point_r;
  end

  assign o_busy = meta_valid || closing_r || take_valid_r || diff_valid_r || div_valid || div_busy
                || tof_valid || tof_busy || coord_valid || coord_busy || o_rec_valid;

`ifndef SYNTHESIS
  // A stop flushes at the next edge, so a hold is checked only from a cycle without one. The
  // disable alone misses the flush, because it sees the registered stop after it has fallen.
  a_meta_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
    i_meta_valid && !o_meta_ready && !i_stop |=> i_meta_valid && $stable(
      i_meta
  ));
  a_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
    o_rec_valid && !i_rec_ready && !i_stop |=> o_rec_valid && $stable(
      o_rec
  ));
  a_ready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ret_ready & ~held_r) == '0);
  a_end_marks_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ret_ready & i_ret_valid & end_mark_r) != '0 |->
      (o_ret_ready & i_ret_valid & end_mark_r) == '1);
  a_one_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_ret_ready & i_ret_valid & ~end_mark_r
  ));
  a_pop_with_meta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop) meta_pop |-> meta_valid);
  a_return_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_point |-> i_ret[grant_lane].f_prev < i_ret[grant_lane].f_peak
                && i_ret[grant_lane].f_next <= i_ret[grant_lane].f_peak);
  a_subbin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
    sub_valid && !sub_side.column |-> subbin <= SUBBIN_W'(1 << SUBBIN_FRAC));
  a_pop_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop) meta_pop |-> closing_r);
  a_meta_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_count <= META_CNT_W'(META_DEPTH));
  a_no_take_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_r |-> o_ret_ready == '0);
  a_div_buf_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
    diff_valid_r && !front_advance && !i_stop |=> diff_valid_r && $stable(
      div_in_nxt
  ));
  a_tof_buf_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
    sub_valid && !div_advance && !i_stop |=> sub_valid && $stable(
      tof_side_in
  ));
  a_coord_buf_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
    range_valid && !tof_advance && !i_stop |=> range_valid && $stable(
      coord_in_nxt
  ));
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_checks
    a_held_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      held_r[lane] |-> i_ret_valid[lane] && i_ret[lane].end_mark == end_mark_r[lane]);
    a_ret_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      i_ret_valid[lane] && !o_ret_ready[lane] && !i_stop |=> i_ret_valid[lane] && $stable(
        i_ret[lane]
    ));
  end
`endif

endmodule
