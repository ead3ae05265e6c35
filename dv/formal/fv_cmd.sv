// Command sequencing harness

module fv_cmd
  import ty_pta_pkg::*;
(
  input logic                   i_clk,
  input logic                   i_rst_n,
  input ring_ctrl_t             i_ctrl,
  input logic                   i_rd_req_ready,
  input logic                   i_rd_beat_valid,
  input rd_beat_t               i_rd_beat,
  input logic                   i_wr_req_ready,
  input logic                   i_wr_beat_ready,
  input logic                   i_wr_done,
  input logic                   i_wr_done_err,
  input logic                   i_build_done,
  input logic                   i_build_err_valid,
  input error_e                 i_build_err_code,
  input logic [OCCUPANCY_W-1:0] i_build_voxels,
  input logic [PAGE_W:0]        i_build_pages,
  input logic                   i_attn_done,
  input logic                   i_attn_err_valid,
  input logic                   i_rd_idle,
  input logic                   i_wr_idle,
  input logic                   i_rd_err,
  input logic                   i_wr_err,
  input perf_evt_t              i_evt
);

  localparam int unsigned FETCH_BEATS = DESC_BEATS;

  // Encoding of the sequencer state that waits for the status response
  localparam logic [3:0] STATE_STATUS_WAIT = 4'd9;

  ring_stat_t stat;
  logic       rd_req_valid;
  rd_req_t    rd_req;
  logic       wr_req_valid;
  wr_req_t    wr_req;
  logic       wr_beat_valid;
  wr_beat_t   wr_beat;
  job_cfg_t   cfg;
  logic       build_start;
  logic       attn_start;
  logic       flush;

  // Unit under proof
  ty_cmd u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_ctrl           (i_ctrl),
    .o_stat           (stat),
    .o_rd_req_valid   (rd_req_valid),
    .i_rd_req_ready   (i_rd_req_ready),
    .o_rd_req         (rd_req),
    .i_rd_beat_valid  (i_rd_beat_valid),
    .i_rd_beat        (i_rd_beat),
    .o_wr_req_valid   (wr_req_valid),
    .i_wr_req_ready   (i_wr_req_ready),
    .o_wr_req         (wr_req),
    .o_wr_beat_valid  (wr_beat_valid),
    .i_wr_beat_ready  (i_wr_beat_ready),
    .o_wr_beat        (wr_beat),
    .i_wr_done        (i_wr_done),
    .i_wr_done_err    (i_wr_done_err),
    .o_cfg            (cfg),
    .o_build_start    (build_start),
    .o_attn_start     (attn_start),
    .o_flush          (flush),
    .i_build_done     (i_build_done),
    .i_build_err_valid(i_build_err_valid),
    .i_build_err_code (i_build_err_code),
    .i_build_voxels   (i_build_voxels),
    .i_build_pages    (i_build_pages),
    .i_attn_done      (i_attn_done),
    .i_attn_err_valid (i_attn_err_valid),
    .i_rd_idle        (i_rd_idle),
    .i_wr_idle        (i_wr_idle),
    .i_rd_err         (i_rd_err),
    .i_wr_err         (i_wr_err),
    .i_evt            (i_evt)
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

  // Port events
  logic fetch_fire;
  logic status_req_fire;
  logic status_beat_fire;
  logic start;
  logic advance;
  logic release_ok;

  assign fetch_fire       = rd_req_valid && i_rd_req_ready;
  assign status_req_fire  = wr_req_valid && i_wr_req_ready;
  assign status_beat_fire = wr_beat_valid && i_wr_beat_ready;
  assign start            = build_start || attn_start;
  assign release_ok       = $signed(i_ctrl.release_count - stat.head) > 0;

  // Descriptor life: fetched, beats returned, started, status written, retired
  logic       in_progress_r;
  logic [2:0] beats_left_r;
  logic [2:0] beat_count_r;
  logic       wait_flag_r;
  logic       job_r;
  logic       status_req_r;
  logic       status_beat_r;
  logic       status_open_r;
  logic       halted_r;
  logic [31:0] head_seen_r;

  assign advance = stat.head != head_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_progress_r <= 1'b0;
      beats_left_r  <= '0;
      beat_count_r  <= '0;
      wait_flag_r   <= 1'b0;
      job_r         <= 1'b0;
      status_req_r  <= 1'b0;
      status_beat_r <= 1'b0;
      status_open_r <= 1'b0;
      halted_r      <= 1'b0;
      head_seen_r   <= '0;
    end else begin
      head_seen_r <= stat.head;
      if (fetch_fire) begin
        in_progress_r <= 1'b1;
        beats_left_r  <= 3'(FETCH_BEATS);
        beat_count_r  <= '0;
      end
      if (i_rd_beat_valid && beats_left_r != '0) begin
        beats_left_r <= beats_left_r - 1'b1;
        beat_count_r <= beat_count_r + 1'b1;
        if (beat_count_r == '0) wait_flag_r <= i_rd_beat.data[32*DW_CTRL+DW0_WAIT];
      end
      if (start) job_r <= 1'b1;
      if (status_req_fire) status_req_r <= 1'b1;
      if (status_beat_fire) status_beat_r <= 1'b1;
      if ((status_req_fire || status_req_r) && (status_beat_fire || status_beat_r) && !status_open_r &&
          !(status_req_r && status_beat_r)) begin
        status_open_r <= 1'b1;
      end
      if (i_wr_done) status_open_r <= 1'b0;
      if (advance) begin
        in_progress_r <= 1'b0;
        job_r         <= 1'b0;
        status_req_r  <= 1'b0;
        status_beat_r <= 1'b0;
      end
      if (i_ctrl.resume) halted_r <= 1'b0;
      else if (stat.set_error) halted_r <= 1'b1;
    end
  end

  // Memory answers: four descriptor beats a fetch, one response a status write
  f_beat_expected :
  assume property (@(posedge i_clk) !i_rst_n || !i_rd_beat_valid ||
                   (beats_left_r != '0 && i_rd_beat.last == (beats_left_r == 3'd1)));
  f_read_idle :
  assume property (@(posedge i_clk) !i_rst_n || !i_rd_idle || (beats_left_r == '0 && !fetch_fire));
  f_done_expected :
  assume property (@(posedge i_clk) !i_rst_n || !i_wr_done || status_open_r);
  f_done_err :
  assume property (@(posedge i_clk) !i_rst_n || !i_wr_done_err || i_wr_done);

`ifndef EARLY_READY
  // The write master raises ready for the status client only while it is offered a request
  f_req_ready :
  assume property (@(posedge i_clk) !i_rst_n || !i_wr_req_ready || wr_req_valid);
  f_beat_ready :
  assume property (@(posedge i_clk) !i_rst_n || !i_wr_beat_ready || wr_beat_valid);
`endif

  // Properties in the prover's form
  p_wait_barrier :
  assert property (@(posedge i_clk) !past_valid || !i_rst_n || !$past(i_rst_n) || !start ||
                   !wait_flag_r || $past(release_ok));
  p_no_overlap :
  assert property (@(posedge i_clk) !i_rst_n || !start || !job_r);
  p_start_fetched :
  assert property (@(posedge i_clk) !i_rst_n || !start || (in_progress_r && beats_left_r == '0 &&
                   beat_count_r == 3'(FETCH_BEATS)));
  p_one_fetch :
  assert property (@(posedge i_clk) !i_rst_n || !fetch_fire || !in_progress_r);
  p_one_status :
  assert property (@(posedge i_clk) !i_rst_n || !((wr_req_valid && status_req_r) ||
                                                   (wr_beat_valid && status_beat_r)));
  p_status_drained :
  assert property (@(posedge i_clk) !past_valid || !i_rst_n || !$past(i_rst_n) ||
                   !wr_req_valid || $past(wr_req_valid) || $past(i_rd_idle && i_wr_idle));
  p_halt_quiet :
  assert property (@(posedge i_clk) !i_rst_n || !halted_r || (!wr_req_valid && !rd_req_valid));
  p_head_step :
  assert property (@(posedge i_clk) !i_rst_n || !advance ||
                   (stat.head == head_seen_r + 1'b1 && status_req_r && status_beat_r &&
                    !status_open_r));
  p_wait_has_write :
  assert property (@(posedge i_clk) !i_rst_n || u_dut.state_r != STATE_STATUS_WAIT ||
                   (status_req_r && status_beat_r));
  p_retire_bound :
  assert property (@(posedge i_clk) !past_valid || !i_rst_n || !$past(i_rst_n) ||
                   !$past(i_wr_done) || advance);

`ifndef FORMAL
  // Check the state encoding taken above
  initial begin
    assert (u_dut.S_STATUS_WAIT == STATE_STATUS_WAIT)
    else $error("fv_cmd: S_STATUS_WAIT is not encoded as %0d", STATE_STATUS_WAIT);
  end

  // The same properties as concurrent assertions
  s_wait_barrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !release_ok |=> !(start && wait_flag_r));
  s_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !job_r);
  s_start_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> in_progress_r && beats_left_r == '0 && beat_count_r == 3'(FETCH_BEATS));
  s_one_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_fire |-> !in_progress_r);
  s_one_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_req_r || status_beat_r |-> !(wr_req_valid && status_req_r) &&
                                      !(wr_beat_valid && status_beat_r));
  s_status_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_rd_idle && i_wr_idle) && !wr_req_valid |=> !wr_req_valid);
  s_halt_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    halted_r |-> !wr_req_valid && !rd_req_valid);
  s_head_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    advance |-> stat.head == head_seen_r + 1'b1 && status_req_r && status_beat_r && !status_open_r);
  s_wait_has_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_dut.state_r == STATE_STATUS_WAIT |-> status_req_r && status_beat_r);
  s_retire_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_done |=> advance);
`endif

endmodule
