// Tychy-FPS distance lanes

module ty_fps_lanes
  import ty_fps_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,

    input logic                i_start,
    input logic   [  SLOT_W:0] i_entries,
    input logic   [  SLOT_W:0] i_count,
    input logic   [SLOT_W-1:0] i_first,
    input point_t              i_first_point,

    output logic o_done,
    output logic o_idle,

    output logic                                     o_rd_en,
    output logic [STORE_ROW_W-1:0]                   o_rd_row,
    input  logic [STORE_BANKS-1:0][STORE_WORD_W-1:0] i_rdata,
    output logic [STORE_BANKS-1:0]                   o_wr_en,
    output logic [STORE_ROW_W-1:0]                   o_wr_row,
    output logic [STORE_BANKS-1:0][STORE_WORD_W-1:0] o_wdata,

    output logic o_rec_valid,
    input  logic i_rec_ready,
    output rec_t o_rec
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned GROUP_W = SLOT_W - LANE_W;
  localparam int unsigned STAGES = 3;

  typedef logic [SLOT_W:0] count_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [LANES-1:0] lane_mask_t;

  // Job
  logic                                     active_r;
  count_t                                   entries_r;
  count_t                                   count_r;
  logic       [STORE_ROW_W-1:0]             last_row_r;
  count_t                                   sample_r;
  count_t                                   sample_nxt;
  count_t                                   count_nxt;
  logic                                     record_last_r;
  logic                                     done_r;

  // Newest sample
  logic       [     SLOT_W-1:0]             newest_index_r;
  point_t                                   newest_point_r;

  // Best entry of the iteration so far
  logic                                     best_found_r;
  logic       [     SLOT_W-1:0]             best_index_r;
  logic       [     DIST_W-1:0]             best_distance_r;
  point_t                                   best_point_r;
  logic                                     best_done_r;
  logic                                     best_first_r;
  logic                                     job_start;
  logic                                     hand_over;
  logic                                     launch;

  // Row reads
  logic                                     rd_active_r;
  logic                                     rd_gap_r;
  logic       [STORE_ROW_W-1:0]             rd_row_r;
  logic                                     rd_issue;
  logic       [STORE_ROW_W-1:0]             rd_row;
  logic                                     lower_r;
  logic                                     upper_r;
  logic       [STORE_ROW_W-1:0]             lower_row_r;
  logic       [STORE_ROW_W-1:0]             upper_row_r;

  // Lane input
  logic                                     in_valid;
  group_t                                   in_group;
  logic                                     in_last;
  lane_mask_t                               in_mask;
  lane_mask_t                               in_newest;
  fps_entry_t [      LANES-1:0]             in_entry;

  // Control beside the lane stages
  logic       [     STAGES-1:0]             stage_valid_r;
  logic       [     STAGES-1:0]             stage_last_r;
  group_t     [     STAGES-1:0]             stage_group_r;
  lane_mask_t [     STAGES-1:0]             stage_mask_r;

  // Lane output and write-back
  fps_entry_t [      LANES-1:0]             out_entry;
  lane_mask_t                               out_candidate;
  logic       [      LANES-1:0][DIST_W-1:0] out_distance;
  point_t     [      LANES-1:0]             out_point;
  logic                                     out_valid;
  logic                                     out_upper;
  fps_entry_t [      LANES-1:0]             lower_entry_r;
  lane_mask_t                               lower_mask_r;

  // Tree output
  logic                                     tree_valid;
  logic                                     tree_last;
  logic                                     tree_found;
  logic       [     SLOT_W-1:0]             tree_index;
  logic       [     DIST_W-1:0]             tree_distance;
  point_t                                   tree_point;

  // Records
  smp_rec_t                                 record;
  rec_t                                     rec_in;
  logic                                     rec_room;
  logic                                     rec_held;
  rec_t                                     rec_out;
  logic                                     rec_take;

  // Lanes of a group that hold entries below C
  function automatic lane_mask_t range_mask(group_t group, count_t entries);
    logic [SLOT_W-LANE_W:0] full_groups;
    full_groups = entries[SLOT_W:LANE_W];
    if ({1'b0, group} < full_groups) return '1;
    if ({1'b0, group} > full_groups) return '0;
    return (lane_mask_t'(1) << entries[LANE_W-1:0]) - 1'b1;
  endfunction

  // Hand the best entry to the record queue, and start the next iteration at once. The queue
  // holds two records, so sampling runs on while the writer holds one back.
  assign job_start = i_start && !active_r;
  assign hand_over = best_done_r && rec_room;
  assign launch    = hand_over && !record_last_r;

  // Job state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      active_r <= 1'b0;
      sample_r <= '0;
      done_r   <= 1'b0;
    end else begin
      done_r <= rec_take && rec_out.last;
      if (i_start && !active_r) begin
        active_r <= 1'b1;
        sample_r <= '0;
      end else if (rec_take && rec_out.last) begin
        active_r <= 1'b0;
      end
      if (hand_over) sample_r <= sample_r + 1'b1;
    end
  end

  // Flag the last record a cycle ahead, from the count that the job state takes next, to keep the
  // compare off the read port
  always_comb begin
    sample_nxt = sample_r;
    if (job_start) sample_nxt = '0;
    if (hand_over) sample_nxt = sample_r + 1'b1;
    count_nxt = job_start ? i_count : count_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) record_last_r <= 1'b0;
    else record_last_r <= (sample_nxt + 1'b1 == count_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (job_start) begin
      entries_r  <= i_entries;
      count_r    <= i_count;
      last_row_r <= STORE_ROW_W'((i_entries - 1'b1) >> (LANE_W + 1));
    end
  end

  // Best entry: the first sample at start, then the running argmax
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      best_found_r <= 1'b0;
      best_done_r  <= 1'b0;
      best_first_r <= 1'b0;
    end else if (i_start && !active_r) begin
      best_found_r <= 1'b1;
      best_done_r  <= 1'b1;
      best_first_r <= 1'b1;
    end else if (hand_over) begin
      best_found_r <= 1'b0;
      best_done_r  <= 1'b0;
      best_first_r <= 1'b0;
    end else if (tree_valid) begin
      if (tree_found) best_found_r <= 1'b1;
      if (tree_last) best_done_r <= 1'b1;
    end
  end

  // Take a later group only on a strictly larger distance, so the lowest index wins a tie
  always_ff @(posedge i_clk) begin
    if (i_start && !active_r) begin
      best_index_r    <= i_first;
      best_distance_r <= DIST_MAX;
      best_point_r    <= i_first_point;
    end else if (tree_valid && tree_found && (!best_found_r || tree_distance > best_distance_r))
    begin
      best_index_r    <= tree_index;
      best_distance_r <= tree_distance;
      best_point_r    <= tree_point;
    end
  end

  // The best entry becomes the newest sample
  always_ff @(posedge i_clk) begin
    if (hand_over) begin
      newest_index_r <= best_index_r;
      newest_point_r <= best_point_r;
    end
  end

  // Read a row every other cycle
  assign rd_issue = launch || (rd_active_r && !rd_gap_r);
  assign rd_row   = launch ? '0 : rd_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      rd_active_r <= 1'b0;
      rd_gap_r    <= 1'b0;
      rd_row_r    <= '0;
      lower_r     <= 1'b0;
      upper_r     <= 1'b0;
    end else begin
      if (rd_issue) begin
        rd_active_r <= (rd_row != last_row_r);
        rd_gap_r    <= 1'b1;
        rd_row_r    <= rd_row + 1'b1;
      end else begin
        rd_gap_r <= 1'b0;
      end
      lower_r <= rd_issue;
      upper_r <= lower_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lower_row_r <= rd_row;
    upper_row_r <= lower_row_r;
  end

  assign o_rd_en  = rd_issue;
  assign o_rd_row = rd_row;

  // Present the lower half of a row in the cycle after its read and the upper half in the next,
  // while the bank wrappers still hold the read data
  assign in_valid = lower_r || upper_r;
  assign in_group = upper_r ? {upper_row_r, 1'b1} : {lower_row_r, 1'b0};
  assign in_last  = upper_r && (upper_row_r == last_row_r);
  assign in_mask  = range_mask(in_group, entries_r);

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      in_entry[l] = upper_r ? i_rdata[l][ENTRY_W+:ENTRY_W] : i_rdata[l][ENTRY_W-1:0];
      in_newest[l] = (in_group == newest_index_r[SLOT_W-1:LANE_W]) &&
          (LANE_W'(l) == newest_index_r[LANE_W-1:0]);
    end
  end

  // Lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    ty_fps_lanes_lane u_lane (
        .i_clk     (i_clk),
        .i_point   (in_entry[l].point),
        .i_distance(in_entry[l].distance),
        .i_taken   (in_entry[l].taken),
        .i_sample  (newest_point_r),
        .i_newest  (in_newest[l]),
        .o_entry   (out_entry[l])
    );
  end

  // Carry each half's group, mask and last flag beside the lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      stage_valid_r <= '0;
      stage_last_r  <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:0], in_valid};
      stage_last_r  <= {stage_last_r[STAGES-2:0], in_valid && in_last};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_group_r <= {stage_group_r[STAGES-2:0], in_group};
    stage_mask_r  <= {stage_mask_r[STAGES-2:0], in_mask};
  end

  assign out_valid = stage_valid_r[STAGES-1];
  assign out_upper = stage_group_r[STAGES-1][0];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      out_candidate[l] = stage_mask_r[STAGES-1][l] && !out_entry[l].taken;
      out_distance[l]  = out_entry[l].distance;
      out_point[l]     = out_entry[l].point;
    end
  end

  // Hold the lower half for one cycle, then write the row back with its upper half. The upper
  // half leaves the lanes an odd number of cycles after the read, so the write never meets a read.
  always_ff @(posedge i_clk) begin
    if (out_valid && !out_upper) begin
      lower_entry_r <= out_entry;
      lower_mask_r  <= stage_mask_r[STAGES-1];
    end
  end

  always_comb begin
    for (int b = 0; b < STORE_BANKS; b++) begin
      o_wr_en[b] = out_valid && out_upper && lower_mask_r[b];
      o_wdata[b] = {out_entry[b], lower_entry_r[b]};
    end
  end

  assign o_wr_row = stage_group_r[STAGES-1][GROUP_W-1:1];

  // Argmax over the iteration
  ty_fps_lanes_argmax u_argmax (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_stop),
      .i_valid    (out_valid),
      .i_last     (stage_last_r[STAGES-1]),
      .i_group    (stage_group_r[STAGES-1]),
      .i_candidate(out_candidate),
      .i_distance (out_distance),
      .i_point    (out_point),
      .o_valid    (tree_valid),
      .o_last     (tree_last),
      .o_found    (tree_found),
      .o_index    (tree_index),
      .o_distance (tree_distance),
      .o_point    (tree_point)
  );

  // Sample record, its distance saturated to 32 bits
  always_comb begin
    record       = '0;
    record.point = best_point_r;
    record.index = 32'(best_index_r);
    if (best_first_r || (best_distance_r >> REC_DIST_W) != '0) record.distance = '1;
    else record.distance = REC_DIST_W'(best_distance_r);
  end

  assign rec_in.data = REC_W'(record);
  assign rec_in.last = record_last_r;

  ty_fifo #(
      .DATA_W($bits(rec_t)),
      .DEPTH (2)
  ) u_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_stop),
      .i_valid(hand_over),
      .o_ready(rec_room),
      .i_data (rec_in),
      .o_valid(rec_held),
      .i_ready(i_rec_ready && !i_stop),
      .o_data (rec_out),
      // verilator lint_off PINCONNECTEMPTY
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign rec_take    = rec_held && i_rec_ready && !i_stop;
  assign o_rec_valid = rec_held;
  assign o_rec       = rec_out;
  assign o_done      = done_r;
  assign o_idle      = !active_r && !rec_held;

`ifndef SYNTHESIS
  // Start only from idle, with a sample count the entries can give
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
  a_start_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_entries != '0 && i_entries <= count_t'(MAX_ENTRIES) && i_count != '0 &&
      i_count <= i_entries && count_t'(i_first) < i_entries);

  // The store port reads or writes, never both
  a_read_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rd_en && (|o_wr_en)));

  // Each iteration finds an untaken entry
  a_winner_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop) best_done_r |-> best_found_r);

  // A record holds until the writer takes it
  a_record_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));

  // The last record is flagged from the registered compare
  a_record_last_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r |-> record_last_r == (sample_r + 1'b1 == count_r));

  // A stop acts at the edge, so the cycle after it is quiet
  a_quiet_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_stop
  ) |-> !o_rd_en && !(|o_wr_en) && !o_rec_valid && !launch && !tree_valid);

  // Nothing streams once the last record is produced
  a_quiet_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      o_rec_valid && o_rec.last |-> !rd_active_r && !in_valid && stage_valid_r == '0 &&
      !tree_valid && !best_done_r);
`endif

endmodule
