// Voxel pass

module ty_fps_vox
  import ty_fps_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pass control
    input logic               i_start,
    input logic               i_stop,
    input logic [ EDGE_W-1:0] i_edge_exp,
    input logic [INDEX_W-1:0] i_start_index,

    // Input points
    input  logic  i_pair_valid,
    output logic  o_pair_ready,
    input  pair_t i_pair,

    // Points to accumulation
    output logic       o_pt_valid,
    input  logic       i_pt_ready,
    output vox_point_t o_pt,

    // Results and status
    output logic              o_done,
    output logic              o_full,
    output logic [  SLOT_W:0] o_voxels,
    output logic [SLOT_W-1:0] o_start_slot,
    output logic              o_clearing,
    output logic              o_stall
);

  localparam int unsigned BUFFER_DEPTH = 6;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STASH_CNT_W = STASH_W + 1;
  localparam logic [BUCKET_W-1:0] LAST_BUCKET = BUCKET_W'(BUCKETS - 1);
  localparam logic [SLOT_W:0] SLOT_LIMIT = (SLOT_W + 1)'(MAX_ENTRIES);

  typedef logic [BUCKET_W-1:0][KEY_W-1:0] hash_mask_t;

  // Gather, for each bucket bit, the key bits whose hash row sets it
  function automatic hash_mask_t hash_masks(input int unsigned choice);
    hash_mask_t                masks;
    logic       [BUCKET_W-1:0] row;
    masks = '0;
    for (int i = 0; i < KEY_W; i++) begin
      row = hash_row(choice, i);
      for (int j = 0; j < BUCKET_W; j++) masks[j][i] = row[j];
    end
    return masks;
  endfunction

  localparam hash_mask_t [CHOICES-1:0] HASH_MASK = {hash_masks(1), hash_masks(0)};

  function automatic logic [BUCKET_W-1:0] bucket_of(input logic [KEY_W-1:0] key,
                                                    input int unsigned choice);
    logic [BUCKET_W-1:0] bucket;
    for (int j = 0; j < BUCKET_W; j++) bucket[j] = ^(key & HASH_MASK[choice][j]);
    return bucket;
  endfunction

  // Pass state
  logic                                       running_r;
  logic                                       failed_r;
  logic                                       done_r;
  logic                                       full_r;
  logic                                       clearing_r;
  logic       [   BUCKET_W-1:0]               clear_bucket_r;
  logic                                       clear_start;
  logic                                       table_flush;
  logic       [       SLOT_W:0]               voxels_r;
  logic       [     SLOT_W-1:0]               start_slot_r;
  logic                                       stop_r;
  logic       [     EDGE_W-1:0]               edge_r;
  logic                                       stall_r;

  // Serializer
  point_t     [            1:0]               ser_points_r;
  logic       [    INDEX_W-1:0]               ser_index_r;
  logic                                       ser_last_r;
  logic       [            1:0]               ser_mask_r;
  logic                                       ser_valid;
  logic                                       ser_lane;
  logic       [            1:0]               ser_rest;
  logic                                       ser_take;
  logic                                       pair_accept;
  point_t                                     ser_point;
  logic       [      KEY_W-1:0]               ser_key;
  logic                                       pair_take;

  // Issue stage
  logic                                       k_valid_r;
  logic       [      KEY_W-1:0]               k_key_r;
  logic       [    CHOICES-1:0][BUCKET_W-1:0] k_bucket_r;
  point_t                                     k_point_r;
  logic       [    INDEX_W-1:0]               k_index_r;
  logic                                       k_last_r;
  logic                                       k_take;
  logic                                       issue;
  logic       [    CHOICES-1:0]               table_room;
  logic                                       out_room;

  // Read stage
  logic                                       d_valid_r;
  logic       [      KEY_W-1:0]               d_key_r;
  point_t                                     d_point_r;
  logic       [    INDEX_W-1:0]               d_index_r;
  logic                                       d_last_r;
  logic       [      STASH-1:0]               stash_hit;
  logic       [     SLOT_W-1:0]               stash_hit_slot;

  // Decision stage
  logic                                       e_valid_r;
  logic       [      KEY_W-1:0]               e_key_r;
  point_t                                     e_point_r;
  logic       [    INDEX_W-1:0]               e_index_r;
  logic                                       e_last_r;
  logic                                       e_is_start_r;
  logic                                       e_stash_hit_r;
  logic       [     SLOT_W-1:0]               e_stash_slot_r;
  logic                                       e_active;
  logic       [    CHOICES-1:0]               bucket_hit;
  logic       [    CHOICES-1:0][  SLOT_W-1:0] bucket_slot;
  logic       [    CHOICES-1:0][     WAY_W:0] way_count;
  logic                                       table_hit;
  logic       [     SLOT_W-1:0]               table_slot;
  logic                                       prev_hit;
  logic                                       found;
  logic       [     SLOT_W-1:0]               found_slot;
  logic                                       both_full;
  logic                                       no_room;
  logic                                       new_voxel;
  logic       [    CHOICES-1:0]               insert;
  logic                                       stash_insert;
  logic       [     SLOT_W-1:0]               slot;

  // Last new key, for a stash insert the read stage did not see
  logic                                       prev_stash_r;
  logic       [      KEY_W-1:0]               prev_key_r;
  logic       [     SLOT_W-1:0]               prev_slot_r;

  // Stash
  logic       [      STASH-1:0]               stash_valid_r;
  logic       [      STASH-1:0][   KEY_W-1:0] stash_key_r;
  logic       [      STASH-1:0][  SLOT_W-1:0] stash_slot_r;
  logic       [STASH_CNT_W-1:0]               stash_count_r;

  // Output queue
  logic                                       out_push;
  vox_point_t                                 out_data;
  logic                                       out_valid;
  logic                                       out_pop;
  logic       [  OUT_CNT_W-1:0]               out_count;
  logic                                       out_ready;
  logic                                       pt_valid_r;

  // Run the pass from start to its last point, failure or stop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      failed_r  <= 1'b0;
      done_r    <= 1'b0;
      full_r    <= 1'b0;
    end else begin
      done_r <= out_pop && o_pt.last;
      full_r <= e_active && no_room && !i_stop;
      if (i_stop || done_r) running_r <= 1'b0;
      else if (i_start) running_r <= 1'b1;
      if (i_stop || i_start) failed_r <= 1'b0;
      else if (e_active && no_room) failed_r <= 1'b1;
    end
  end

  assign o_done = done_r;
  assign o_full = full_r;

  // Register the stop for the ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stop_r <= 1'b0;
    else stop_r <= i_stop;
  end

  // Clear one bucket of each table a cycle after reset and after each pass
  assign clear_start = done_r || (i_stop && running_r);
  assign table_flush = i_stop || clear_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r     <= 1'b1;
      clear_bucket_r <= '0;
    end else if (clear_start) begin
      clearing_r     <= 1'b1;
      clear_bucket_r <= '0;
    end else if (clearing_r) begin
      clearing_r     <= (clear_bucket_r != LAST_BUCKET);
      clear_bucket_r <= clear_bucket_r + 1'b1;
    end
  end

  assign o_clearing = clearing_r;

  // Serialize the pairs, lane 0 first
  assign ser_valid = |ser_mask_r;
  assign ser_lane = !ser_mask_r[0];
  assign ser_rest = ser_mask_r & ~(2'b01 << ser_lane);
  assign ser_point = ser_points_r[ser_lane];
  assign ser_take = ser_valid && k_take;

  // Take no pair in the first cycle of a stop, and raise the ready from its second cycle on. The
  // stop reaches the ready through a flop, because the ready is timed as a port.
  assign pair_accept = running_r && !failed_r && (!ser_valid || (k_take && ser_rest == '0));
  assign pair_take = i_pair_valid && pair_accept && !i_stop;
  assign o_pair_ready = stop_r || pair_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      ser_mask_r <= '0;
    end else if (pair_take) begin
      ser_mask_r <= i_pair.valid;
    end else if (ser_take) begin
      ser_mask_r <= ser_rest;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_take) begin
      ser_points_r <= i_pair.point;
      ser_index_r  <= i_pair.index;
      ser_last_r   <= i_pair.last;
    end
  end

  // Register the edge exponent, which is static for cycles before the first point, so that the
  // shift and the hash start from a flop
  always_ff @(posedge i_clk) begin
    edge_r <= i_edge_exp;
  end

  // Quantize to the key
  assign ser_key = {
    COORD_W'($signed(ser_point.z) >>> edge_r),
    COORD_W'($signed(ser_point.y) >>> edge_r),
    COORD_W'($signed(ser_point.x) >>> edge_r)
  };

  // Issue the lookup when both buffers and the output queue have room for it
  assign out_room = (32'(out_count) + 32'(d_valid_r) + 32'(e_valid_r) + 1) <= OUT_DEPTH;
  // A stop flushes every stage at the edge, so the issue need not wait for it; a table access in
  // that cycle is harmless because the clear follows
  assign issue = k_valid_r && (&table_room) && out_room && !failed_r;
  assign k_take = !k_valid_r || issue;

  // Count the held issue a cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stall_r <= 1'b0;
    else stall_r <= k_valid_r && !(&table_room) && out_room && !failed_r && !i_stop;
  end

  assign o_stall = stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) k_valid_r <= 1'b0;
    else if (k_take) k_valid_r <= ser_valid;
  end

  // Hash the key into a bucket of each table
  always_ff @(posedge i_clk) begin
    if (ser_take) begin
      k_key_r       <= ser_key;
      k_bucket_r[0] <= bucket_of(ser_key, 0);
      k_bucket_r[1] <= bucket_of(ser_key, 1);
      k_point_r     <= ser_point;
      k_index_r     <= ser_index_r + INDEX_W'(ser_lane);
      k_last_r      <= ser_last_r && (ser_rest == '0);
    end
  end

  // Choice tables
  for (genvar t = 0; t < CHOICES; t++) begin : g_table
    ty_fps_vox_table #(
        .BUFFER_DEPTH(BUFFER_DEPTH)
    ) u_table (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_flush       (table_flush),
        .i_clear       (clearing_r),
        .i_clear_bucket(clear_bucket_r),
        .i_issue       (issue),
        .i_bucket      (k_bucket_r[t]),
        .o_room        (table_room[t]),
        .i_key         (e_key_r),
        .o_hit         (bucket_hit[t]),
        .o_hit_slot    (bucket_slot[t]),
        .o_count       (way_count[t]),
        .i_insert      (insert[t]),
        .i_insert_slot (voxels_r[SLOT_W-1:0])
    );
  end

  // Read stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      d_valid_r <= 1'b0;
      e_valid_r <= 1'b0;
    end else begin
      d_valid_r <= issue;
      e_valid_r <= d_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      d_key_r   <= k_key_r;
      d_point_r <= k_point_r;
      d_index_r <= k_index_r;
      d_last_r  <= k_last_r;
    end
  end

  // Look the key up in the stash
  always_comb begin
    stash_hit_slot = '0;
    for (int s = 0; s < STASH; s++) begin
      stash_hit[s] = stash_valid_r[s] && (stash_key_r[s] == d_key_r);
      if (stash_hit[s]) stash_hit_slot = stash_hit_slot | stash_slot_r[s];
    end
  end

  always_ff @(posedge i_clk) begin
    e_key_r        <= d_key_r;
    e_point_r      <= d_point_r;
    e_index_r      <= d_index_r;
    e_last_r       <= d_last_r;
    e_is_start_r   <= (d_index_r == i_start_index);
    e_stash_hit_r  <= |stash_hit;
    e_stash_slot_r <= stash_hit_slot;
  end

  // Decide: found in a bucket, the stash or the last insert, else place the new key
  // A stop is applied at the registers that outlive it, not here, to keep it off the decision.
  // The stages, the queue and the table buffers empty at the same edge.
  assign e_active = e_valid_r && !failed_r;

  assign table_hit = |bucket_hit;
  assign table_slot = bucket_hit[0] ? bucket_slot[0] : bucket_slot[1];

  assign prev_hit = prev_stash_r && (prev_key_r == e_key_r);
  assign found = table_hit || e_stash_hit_r || prev_hit;
  assign found_slot = table_hit ? table_slot : e_stash_hit_r ? e_stash_slot_r : prev_slot_r;

  assign both_full = (way_count[0] == (WAY_W + 1)'(WAYS)) && (way_count[1] == (WAY_W + 1)'(WAYS));
  assign no_room   = !found && ((voxels_r == SLOT_LIMIT) ||
                                (both_full && (stash_count_r == STASH_CNT_W'(STASH))));
  assign new_voxel = e_active && !found && !no_room;

  // The tables take no insert in a cycle that flushes them
  assign insert[0] = new_voxel && !both_full && (way_count[0] <= way_count[1]) && !i_stop;
  assign insert[1] = new_voxel && !both_full && (way_count[0] > way_count[1]) && !i_stop;
  assign stash_insert = new_voxel && both_full;

  assign slot = found ? found_slot : voxels_r[SLOT_W-1:0];

  // Count the voxels and keep the slot of the start point
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      voxels_r     <= '0;
      start_slot_r <= '0;
    end else begin
      if (new_voxel && !i_stop) voxels_r <= voxels_r + 1'b1;
      if (e_active && !no_room && e_is_start_r && !i_stop) start_slot_r <= slot;
    end
  end

  assign o_voxels     = voxels_r;
  assign o_start_slot = start_slot_r;

  // Remember the last new key
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) prev_stash_r <= 1'b0;
    else prev_stash_r <= stash_insert;
  end

  always_ff @(posedge i_clk) begin
    if (new_voxel) begin
      prev_key_r  <= e_key_r;
      prev_slot_r <= voxels_r[SLOT_W-1:0];
    end
  end

  // Fill the stash in order; it empties with the table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_start) begin
      stash_valid_r <= '0;
      stash_count_r <= '0;
    end else if (stash_insert && !i_stop) begin
      stash_valid_r[stash_count_r[STASH_W-1:0]] <= 1'b1;
      stash_count_r                             <= stash_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stash_insert) begin
      stash_key_r[stash_count_r[STASH_W-1:0]]  <= e_key_r;
      stash_slot_r[stash_count_r[STASH_W-1:0]] <= voxels_r[SLOT_W-1:0];
    end
  end

  // Queue the points for accumulation
  assign out_push       = e_active && !no_room;
  assign out_data.slot  = slot;
  assign out_data.first = !found;
  assign out_data.point = e_point_r;
  assign out_data.index = e_index_r;
  assign out_data.last  = e_last_r;

  ty_fifo #(
      .DATA_W($bits(vox_point_t)),
      .DEPTH (OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_stop),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (out_data),
      .o_valid(out_valid),
      .i_ready(out_pop),
      .o_data (o_pt),
      .o_count(out_count)
  );

  // Keep the output valid in a flop beside the queue's count, so that it reaches the port from a
  // register alone. A stop empties both at the edge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) pt_valid_r <= 1'b0;
    else pt_valid_r <= out_push || (out_count > OUT_CNT_W'(1)) || (out_valid && !out_pop);
  end

  assign o_pt_valid = pt_valid_r;
  assign out_pop    = pt_valid_r && i_pt_ready && !i_stop;

`ifndef SYNTHESIS
  // A stop may drop the waiting pair, because the reader flushes on the same stop. The reader is
  // idle once the stop falls, when the ready is still high.
  a_pair_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pair_valid && !o_pair_ready && !i_stop |=> i_stop || (i_pair_valid && $stable(
      i_pair
  )));
  a_no_pair_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_r && !i_stop |-> !i_pair_valid);
  a_pair_has_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pair_valid |-> i_pair.valid != 2'b00);
  a_pt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pt_valid && !i_pt_ready && !i_stop ##1 !i_stop |-> o_pt_valid && $stable(
      o_pt
  ));
  a_start_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !clearing_r && !running_r);
  a_no_insert_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clearing_r |-> !e_valid_r && !d_valid_r && !k_valid_r && !new_voxel);
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_ready);
  a_voxels_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) voxels_r <= SLOT_LIMIT);
  a_stash_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stash_count_r <= STASH_CNT_W'(STASH));
  a_one_stash_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(stash_hit));
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_full_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full |=> !o_full);
  a_no_output_after_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) failed_r |-> !out_push);
  a_edge_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r |-> edge_r == i_edge_exp);
  a_pt_valid_matches_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pt_valid == out_valid);
  a_quiet_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_r |-> o_pair_ready && !o_pt_valid && !pair_take && !out_push && !o_stall);
  a_stall_held_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stall |-> $past(
      k_valid_r && !issue && !i_stop
  ));
`endif

endmodule
