// Event ingest and column control

module ty_lhr_ingest
  import ty_lhr_pkg::*;
#(
    localparam int unsigned BUF_W = $clog2(BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Event port
    input  logic                  i_evt_valid,
    output logic                  o_evt_ready,
    input  logic [           1:0] i_evt_kind,
    input  logic [EVT_DATA_W-1:0] i_evt_data,

    // Configuration and control
    input logic [   CHANNELS-1:0] i_chan_enable,
    input logic [      TDC_W-1:0] i_gate_start,
    input logic [BIN_SHIFT_W-1:0] i_bin_shift,
    input logic                   i_enable,
    input logic                   i_start,
    input logic                   i_stop,
    input logic                   i_halted,

    // Increments
    output logic [LANES-1:0]                 o_inc_valid,
    output logic [BUF_W-1:0]                 o_inc_buf,
    output logic [LANES-1:0][LANE_BIN_W-1:0] o_inc_bin,

    // Buffer hand-over
    output logic                             o_accum_start,
    output logic [  BUF_W-1:0]               o_accum_buf,
    input  logic [BUFFERS-1:0]               i_accum_idle,
    input  logic [BUFFERS-1:0][CHANNELS-1:0] i_sat,
    output logic                             o_clear_start,
    input  logic                             i_clearing,
    output logic                             o_pass_start,
    output logic [  BUF_W-1:0]               o_pass_buf,
    output logic                             o_pass_abort,
    input  logic                             i_pass_done,

    // Metadata of the column whose pass starts
    output logic      o_meta_valid,
    input  logic      i_meta_ready,
    output col_meta_t o_meta,

    // Counters and status
    output cnt_evt_t o_cnt,
    output logic     o_clearing,
    output logic     o_busy
);

  typedef logic [BUF_W-1:0] buf_t;

  // Column metadata held with its buffer, without the saturation mask
  typedef struct packed {
    logic [COLUMN_NUM_W-1:0]          number;
    logic [AZ_W-1:0]                  azimuth;
    logic [SHOT_W-1:0]                shots;
    logic [DROP_W-1:0]                dropped;
    logic [CHANNELS-1:0][TOTAL_W-1:0] total;
  } buf_meta_t;

  typedef enum logic [1:0] {
    BUF_FREE  = 2'd0,
    BUF_ACCUM = 2'd1,
    BUF_FULL  = 2'd2,
    BUF_PROC  = 2'd3
  } buf_state_e;

  typedef enum logic [1:0] {
    COL_NONE  = 2'd0,
    COL_ACCUM = 2'd1,
    COL_DROP  = 2'd2
  } col_state_e;

  // Beat and the state it is judged by
  logic                                          beat_valid_r;
  evt_kind_e                                     beat_kind_r;
  logic       [  EVT_DATA_W-1:0]                 beat_data_r;
  logic                                          beat_run_r;
  logic                                          engine_run;

  // Configuration copies
  logic       [    CHANNELS-1:0]                 chan_enable_r;
  logic       [       TDC_W-1:0]                 gate_start_r;
  logic       [ BIN_SHIFT_W-1:0]                 bin_shift_r;

  // Column and buffer state
  col_state_e                                    col_state_r;
  buf_t                                          accum_buf_r;
  buf_t                                          next_accum_r;
  buf_t                                          proc_next_r;
  buf_t                                          proc_buf_r;
  buf_state_e [     BUFFERS-1:0]                 buf_state_r;
  logic       [COLUMN_NUM_W-1:0]                 col_number_r;
  logic       [      DROP_W-1:0]                 drop_run_r;
  buf_meta_t  [     BUFFERS-1:0]                 meta_r;
  logic       [     BUFFERS-1:0]                 sat_pending_r;
  logic                                          clearing_r;
  logic                                          hist_clearing_r;
  logic                                          clear_start_r;

  // Metadata offer and pass control
  logic                                          offer;
  logic                                          meta_valid_r;
  logic                                          meta_take;
  logic                                          pass_start_r;
  logic                                          pass_abort_r;
  logic       [     BUFFERS-1:0][  CHANNELS-1:0] sat_r;

  // Beat decode
  evt_slot_t  [       LANES-1:0]                 slot;
  logic       [       LANES-1:0]                 slot_lost;
  logic       [       LANES-1:0]                 slot_gated;
  logic       [       LANES-1:0]                 slot_taken;
  logic       [       LANES-1:0][     BIN_W-1:0] slot_bin;
  logic       [    CHANNELS-1:0]                 chan_taken;
  logic                                          accumulating;
  logic                                          is_events;
  logic                                          is_shot;
  logic                                          is_column;
  logic                                          col_close;
  logic                                          col_open;
  logic                                          open_accum;
  logic                                          open_drop;
  logic                                          sat_count;
  logic                                          pass_free;
  buf_t                                          sat_buf;

  // Outputs
  logic       [       LANES-1:0]                 inc_valid_r;
  buf_t                                          inc_buf_r;
  logic       [       LANES-1:0][LANE_BIN_W-1:0] inc_bin_r;
  logic                                          accum_start_r;
  buf_t                                          accum_start_buf_r;
  cnt_evt_t                                      cnt_r;
  cnt_evt_t                                      cnt_nxt;

  // Take a beat in every cycle out of reset
  assign o_evt_ready = i_rst_n;
  assign engine_run  = i_enable && !i_halted && !i_start && !clearing_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_evt_valid;
    end
  end

  // Copy the configuration, static while the engine is enabled
  always_ff @(posedge i_clk) begin
    chan_enable_r <= i_chan_enable;
    gate_start_r  <= i_gate_start;
    bin_shift_r   <= i_bin_shift;
  end

  always_ff @(posedge i_clk) begin
    beat_kind_r <= evt_kind_e'(i_evt_kind);
    beat_data_r <= i_evt_data;
    beat_run_r  <= engine_run;
  end

  assign is_events    = beat_valid_r && beat_kind_r == EVT_EVENTS;
  assign is_shot      = beat_valid_r && beat_kind_r == EVT_SHOT;
  assign is_column    = beat_valid_r && beat_kind_r == EVT_COLUMN && beat_run_r;
  assign accumulating = beat_run_r && col_state_r == COL_ACCUM;

  // Classify each slot: lost, gated or taken
  always_comb begin
    chan_taken = '0;
    for (int l = 0; l < LANES; l++) begin
      logic [TDC_W:0] diff;
      logic [TDC_W-1:0] shifted;
      logic in_gate;
      slot[l] = evt_slot_t'(beat_data_r[l*SLOT_W+:SLOT_W]);
      diff = {1'b0, slot[l].code} - {1'b0, gate_start_r};
      shifted = diff[TDC_W-1:0] >> bin_shift_r;
      in_gate = !diff[TDC_W] && shifted[TDC_W-1:BIN_W] == '0;
      slot_bin[l] = shifted[BIN_W-1:0];
      slot_lost[l] = is_events && slot[l].valid && !accumulating;
      slot_gated[l] = is_events && slot[l].valid && accumulating
                   && !(in_gate && chan_enable_r[{LANE_W'(l), slot[l].channel}]);
      slot_taken[l] = is_events && slot[l].valid && accumulating
                   && in_gate && chan_enable_r[{LANE_W'(l), slot[l].channel}];
      chan_taken[{LANE_W'(l), slot[l].channel}] = slot_taken[l];
    end
  end

  // Close and open columns
  assign col_close  = is_column && col_state_r == COL_ACCUM;
  assign col_open   = is_column;
  assign open_accum = col_open && buf_state_r[next_accum_r] == BUF_FREE;
  assign open_drop  = col_open && !open_accum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_stop) begin
      col_state_r  <= COL_NONE;
      accum_buf_r  <= '0;
      next_accum_r <= '0;
      col_number_r <= '0;
      drop_run_r   <= '0;
    end else if (col_open) begin
      col_number_r <= col_number_r + 1'b1;
      if (open_accum) begin
        col_state_r  <= COL_ACCUM;
        accum_buf_r  <= next_accum_r;
        next_accum_r <= next_accum_r + 1'b1;
        drop_run_r   <= '0;
      end else begin
        col_state_r <= COL_DROP;
        if (drop_run_r != '1) drop_run_r <= drop_run_r + 1'b1;
      end
    end
  end

  // Move the buffers through FREE, ACCUM, FULL and PROC. The histogram sees the stop through
  // pass_abort one cycle later, so a stop frees the buffer of a running or starting pass only
  // with that abort, which keeps PROC equal to the histogram's pass.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || pass_abort_r) begin
      for (int b = 0; b < BUFFERS; b++) buf_state_r[b] <= BUF_FREE;
      proc_next_r <= '0;
      proc_buf_r  <= '0;
    end else if (i_stop) begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (buf_state_r[b] != BUF_PROC || (i_pass_done && proc_buf_r == buf_t'(b))) begin
          buf_state_r[b] <= BUF_FREE;
        end
      end
      if (pass_start_r) buf_state_r[proc_next_r] <= BUF_PROC;
    end else begin
      if (col_close) buf_state_r[accum_buf_r] <= BUF_FULL;
      if (open_accum) buf_state_r[next_accum_r] <= BUF_ACCUM;
      if (pass_start_r) begin
        buf_state_r[proc_next_r] <= BUF_PROC;
        proc_buf_r               <= proc_next_r;
        proc_next_r              <= proc_next_r + 1'b1;
      end
      if (i_pass_done) buf_state_r[proc_buf_r] <= BUF_FREE;
    end
  end

  // Record the column's metadata in its buffer
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (open_accum && next_accum_r == buf_t'(b)) begin
        meta_r[b].number  <= col_number_r;
        meta_r[b].dropped <= drop_run_r;
        meta_r[b].shots   <= '0;
        meta_r[b].total   <= '0;
      end else if (accum_buf_r == buf_t'(b)) begin
        if (col_close) meta_r[b].azimuth <= beat_data_r[AZ_W-1:0];
        if (accumulating && is_shot && meta_r[b].shots != '1) begin
          meta_r[b].shots <= meta_r[b].shots + 1'b1;
        end
        for (int c = 0; c < CHANNELS; c++) begin
          if (chan_taken[c] && meta_r[b].total[c] != '1) begin
            meta_r[b].total[c] <= meta_r[b].total[c] + 1'b1;
          end
        end
      end
    end
  end

  // Offer the oldest full buffer once its increments have drained and the last pass has ended
  always_comb begin
    pass_free = 1'b1;
    for (int b = 0; b < BUFFERS; b++) begin
      if (buf_state_r[b] == BUF_PROC) pass_free = i_pass_done;
    end
  end

  // Register the offer, which is withdrawn in the cycle after a halt or stop. The offer waits
  // for the handshake's pass start, so a buffer is offered once.
  assign offer = buf_state_r[proc_next_r] == BUF_FULL && i_accum_idle[proc_next_r] && pass_free
              && !meta_take && !pass_start_r && !pass_abort_r && !i_halted && !i_stop && !i_start;
  assign meta_take = meta_valid_r && i_meta_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_valid_r <= 1'b0;
      pass_start_r <= 1'b0;
      pass_abort_r <= 1'b0;
    end else begin
      meta_valid_r <= offer;
      pass_start_r <= meta_take && !i_stop && !i_start;
      pass_abort_r <= i_stop;
    end
  end

  // Copy the saturation flags, final once a buffer has drained
  always_ff @(posedge i_clk) sat_r <= i_sat;

  always_comb begin
    o_meta_valid = meta_valid_r;
    o_meta.number = meta_r[proc_next_r].number;
    o_meta.azimuth = meta_r[proc_next_r].azimuth;
    o_meta.shots = meta_r[proc_next_r].shots;
    o_meta.dropped = meta_r[proc_next_r].dropped;
    o_meta.saturated = sat_r[proc_next_r];
    o_meta.total = meta_r[proc_next_r].total;
  end

  // Start the pass in the cycle after the handshake, and abort it in the cycle after a stop
  assign o_pass_start = pass_start_r;
  assign o_pass_buf   = proc_next_r;
  assign o_pass_abort = pass_abort_r;

  // Count a closed column's saturated channels once its increments have drained
  always_comb begin
    sat_count = 1'b0;
    sat_buf   = '0;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (sat_pending_r[b] && i_accum_idle[b]) begin
        sat_count = 1'b1;
        sat_buf   = buf_t'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_pending_r <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (col_close && accum_buf_r == buf_t'(b)) begin
          sat_pending_r[b] <= 1'b1;
        end else if (sat_count && sat_buf == buf_t'(b)) begin
          sat_pending_r[b] <= 1'b0;
        end
      end
    end
  end

  // Run the clear pass after reset and after each start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_start_r   <= 1'b1;
      clearing_r      <= 1'b1;
      hist_clearing_r <= 1'b0;
    end else begin
      clear_start_r   <= i_start;
      hist_clearing_r <= i_clearing;
      if (i_start) clearing_r <= 1'b1;
      else if (hist_clearing_r && !i_clearing) clearing_r <= 1'b0;
    end
  end

  // Report the clear pass from the cycle after the start, which the registers cover with their
  // own start pulse
  assign o_clear_start = clear_start_r;
  assign o_clearing    = clearing_r;

  always_comb begin
    o_busy = o_clearing;
    for (int b = 0; b < BUFFERS; b++) begin
      if (buf_state_r[b] == BUF_FULL || buf_state_r[b] == BUF_PROC) o_busy = 1'b1;
    end
  end

  // Register the increments and the hand-over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_valid_r   <= '0;
      accum_start_r <= 1'b0;
    end else begin
      inc_valid_r   <= slot_taken;
      accum_start_r <= open_accum;
    end
  end

  always_ff @(posedge i_clk) begin
    inc_buf_r         <= accum_buf_r;
    accum_start_buf_r <= next_accum_r;
    for (int l = 0; l < LANES; l++) inc_bin_r[l] <= {slot[l].channel, slot_bin[l]};
  end

  assign o_inc_valid   = inc_valid_r;
  assign o_inc_buf     = inc_buf_r;
  assign o_inc_bin     = inc_bin_r;
  assign o_accum_start = accum_start_r;
  assign o_accum_buf   = accum_start_buf_r;

  // Counter increments
  always_comb begin
    cnt_nxt              = '0;
    cnt_nxt.evt_taken    = EVT_COUNT_W'($countones(slot_taken));
    cnt_nxt.evt_gated    = EVT_COUNT_W'($countones(slot_gated));
    cnt_nxt.evt_lost     = EVT_COUNT_W'($countones(slot_lost));
    cnt_nxt.shot         = accumulating && is_shot;
    cnt_nxt.column       = col_close;
    cnt_nxt.dropped      = open_drop;
    cnt_nxt.sat_channels = sat_count ? SAT_COUNT_W'($countones(i_sat[sat_buf])) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cnt_r <= '0;
    else cnt_r <= cnt_nxt;
  end

  assign o_cnt = cnt_r;

`ifndef SYNTHESIS
  a_one_accum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(buf_state_r[0] == BUF_ACCUM && buf_state_r[1] == BUF_ACCUM));
  a_one_proc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(buf_state_r[0] == BUF_PROC && buf_state_r[1] == BUF_PROC));
  a_accum_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    col_state_r == COL_ACCUM |-> buf_state_r[accum_buf_r] == BUF_ACCUM);
  a_done_in_proc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop || i_start)
    i_pass_done |-> buf_state_r[proc_buf_r] == BUF_PROC);
  a_meta_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_meta_valid && !i_meta_ready && !i_halted && !i_stop |=> o_meta_valid && $stable(
      o_meta
  ));
  a_meta_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_meta_valid |-> buf_state_r[proc_next_r] == BUF_FULL && i_accum_idle[proc_next_r]);
  a_pass_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pass_start |-> buf_state_r[proc_next_r] == BUF_FULL && $past(
      meta_take
  ) && !o_meta_valid);
  a_abort_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_pass_abort == $past(
      i_stop
  ));
  a_no_pass_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_stop) |-> !o_pass_start);
  a_sat_counted_before_reuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_accum |-> !sat_pending_r[next_accum_r]);
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_evt_ready);
`endif

endmodule
