// Tychy-FPS job control

module ty_fps_ctl
  import ty_fps_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job and its pulses from the registers
    input job_t i_job,
    input logic i_start,
    input logic i_abort,

    // Status to the registers
    output logic    o_busy,
    output phase_e  o_phase,
    output logic    o_job_end,
    output err_e    o_job_error,
    output logic    o_job_aborted,
    output result_t o_result,
    output logic    o_stop,

    // Input reader
    output logic o_rd_start,
    input  logic i_rd_idle,
    input  logic i_rd_error,

    // Voxel pass
    output logic              o_vox_start,
    input  logic              i_vox_done,
    input  logic              i_vox_full,
    input  logic              i_clearing,
    input  logic [  SLOT_W:0] i_voxels,
    input  logic [SLOT_W-1:0] i_start_slot,

    // Accumulation and finish pass
    input  logic i_acc_idle,
    output logic o_finish_start,
    input  logic i_finish_done,

    // Point store and sampling
    output logic [SLOT_W-1:0] o_capture_index,
    output logic              o_smp_start,
    output logic [  SLOT_W:0] o_smp_entries,
    output logic [  SLOT_W:0] o_smp_count,
    output logic [SLOT_W-1:0] o_smp_first,
    input  logic              i_smp_done,
    input  logic              i_smp_idle,

    // Record writer
    input logic i_wr_idle,
    input logic i_wr_error
);

  localparam int unsigned WORD_W = 32;
  localparam logic [WORD_W-1:0] SAMPLE_MAX_POINTS = WORD_W'(MAX_ENTRIES);
  localparam logic [WORD_W-1:0] VOXEL_MAX_POINTS = WORD_W'(MAX_POINTS);
  localparam int unsigned ALIGN_W = $clog2(BEAT_BYTES);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_CLEAR,
    ST_READ,
    ST_FINISH,
    ST_SAMPLE,
    ST_FLUSH,
    ST_DRAIN
  } state_e;

  state_e               state_r;
  state_e               state_nxt;
  logic                 busy_r;

  // Job checks
  logic                 voxel_mode;
  logic                 sample_mode;
  logic                 sampling;
  logic                 bad_mode;
  logic                 bad_stride;
  logic                 bad_count;
  logic                 bad_samples;
  logic                 bad_align;
  logic                 bad_job;
  logic                 bad_job_r;

  // Errors of this cycle, lowest code first
  logic                 any_error;
  err_e                 cycle_error;
  err_e                 error_r;
  logic                 aborted_r;
  logic                 abort_now;

  // Phase progress
  logic                 vox_done_r;
  logic                 finish_done_r;
  logic                 smp_done_r;
  logic                 first_cycle_r;
  logic                 end_now;
  logic                 end_r;
  logic                 read_over;
  logic                 drain_over;

  // Pulses to the units
  logic                 rd_start_r;
  logic                 vox_start_r;
  logic                 finish_start_r;
  logic                 smp_start_r;

  // Voxel pass results and the sampling sizes
  logic    [  SLOT_W:0] voxels_r;
  logic    [SLOT_W-1:0] start_slot_r;
  logic    [  SLOT_W:0] entries_r;
  logic    [  SLOT_W:0] take_r;
  logic    [SLOT_W-1:0] first_r;
  logic                 short_r;
  logic    [  SLOT_W:0] entries;
  logic                 short_take;
  logic                 short_take_r;
  result_t              result_r;
  logic    [SLOT_W-1:0] capture_r;

  // Decode the mode
  assign voxel_mode = (i_job.mode == MODE_VOXEL) || (i_job.mode == MODE_VOXEL_SAMPLE);
  assign sample_mode = (i_job.mode == MODE_SAMPLE);
  assign sampling = (i_job.mode == MODE_SAMPLE) || (i_job.mode == MODE_VOXEL_SAMPLE);

  // Check the job, which the registers hold still from START until it ends
  assign bad_mode = (i_job.mode == MODE_RESERVED);
  assign bad_stride = (i_job.stride != 8'd8) && (i_job.stride != 8'd16);
  assign bad_count = (i_job.count == '0) || (i_job.count > VOXEL_MAX_POINTS) ||
                     (sample_mode && (i_job.count > SAMPLE_MAX_POINTS));
  assign bad_samples = sampling && ((i_job.start_index >= i_job.count) ||
                                    (i_job.samples == '0) || (i_job.samples > i_job.count));
  assign bad_align = (i_job.in_addr[ALIGN_W-1:0] != '0) ||
                     (voxel_mode && (i_job.vox_addr[ALIGN_W-1:0] != '0)) ||
                     (sampling && (i_job.smp_addr[ALIGN_W-1:0] != '0));
  assign bad_job = bad_mode || bad_stride || bad_count || bad_samples || bad_align;

  // Register the verdict on every cycle, off the path of the start. The job has been still for a
  // cycle when start arrives, because the CTRL write follows the last job write by two cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_job_r <= 1'b0;
    end else begin
      bad_job_r <= bad_job;
    end
  end

  // Take the lowest code among this cycle's errors
  always_comb begin
    cycle_error = ERR_NONE;
    if (i_wr_error) cycle_error = ERR_WRITE;
    if (i_rd_error) cycle_error = ERR_READ;
    if (i_vox_full) cycle_error = ERR_VOXEL_FULL;
  end

  assign any_error = (cycle_error != ERR_NONE);

  // ABORT counts in any busy phase but the drain. It arrives one cycle after its write, so it
  // also counts in the first cycle of a drain that an error started in the write's cycle.
  assign abort_now = i_abort && busy_r && ((state_r != ST_DRAIN) || first_cycle_r);

  // The reader reports idle in the cycle of its start pulse, so that cycle is skipped
  assign read_over = sample_mode ? (!rd_start_r && i_rd_idle) :
                                   (vox_done_r && i_acc_idle && i_rd_idle);

  // Units see stop for one cycle before their idle counts
  assign drain_over = !first_cycle_r && i_rd_idle && i_wr_idle && i_acc_idle && i_smp_idle;

  // Phase sequence
  always_comb begin
    state_nxt = state_r;
    end_now   = 1'b0;
    unique case (state_r)
      ST_IDLE: begin
        if (i_start && bad_job_r) begin
          end_now = 1'b1;
        end else if (i_start && voxel_mode && i_clearing) begin
          state_nxt = ST_CLEAR;
        end else if (i_start) begin
          state_nxt = ST_READ;
        end
      end
      ST_CLEAR: begin
        if (!i_clearing) state_nxt = ST_READ;
      end
      ST_READ: begin
        if (read_over) state_nxt = sample_mode ? ST_SAMPLE : ST_FINISH;
      end
      ST_FINISH: begin
        if (finish_done_r) state_nxt = sampling ? ST_SAMPLE : ST_FLUSH;
      end
      ST_SAMPLE: begin
        if (smp_done_r) state_nxt = ST_FLUSH;
      end
      ST_FLUSH: begin
        if (!first_cycle_r && i_wr_idle) begin
          end_now   = 1'b1;
          state_nxt = ST_IDLE;
        end
      end
      ST_DRAIN: begin
        if (drain_over) begin
          end_now   = 1'b1;
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase

    // Errors and ABORT take every running phase to the drain. ABORT was written a cycle
    // earlier, before a done end in this cycle, so it wins over that end.
    if ((state_r != ST_IDLE) && (state_r != ST_DRAIN) && (any_error || abort_now)) begin
      end_now   = 1'b0;
      state_nxt = ST_DRAIN;
    end

    // An error in the drain's last cycle keeps it open one more cycle to be reported
    if ((state_r == ST_DRAIN) && any_error) begin
      end_now   = 1'b0;
      state_nxt = ST_DRAIN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_IDLE;
      busy_r         <= 1'b0;
      first_cycle_r  <= 1'b0;
      end_r          <= 1'b0;
      rd_start_r     <= 1'b0;
      vox_start_r    <= 1'b0;
      finish_start_r <= 1'b0;
      smp_start_r    <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      busy_r         <= (state_nxt != ST_IDLE);
      first_cycle_r  <= (state_nxt != state_r);
      end_r          <= end_now;
      rd_start_r     <= (state_nxt == ST_READ) && (state_r != ST_READ);
      vox_start_r    <= (state_nxt == ST_READ) && (state_r != ST_READ) && voxel_mode;
      finish_start_r <= (state_nxt == ST_FINISH) && (state_r != ST_FINISH);
      smp_start_r    <= (state_nxt == ST_SAMPLE) && (state_r != ST_SAMPLE);
    end
  end

  // Phase events, held until the phase moves on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vox_done_r    <= 1'b0;
      finish_done_r <= 1'b0;
      smp_done_r    <= 1'b0;
    end else if (state_r == ST_IDLE) begin
      vox_done_r    <= 1'b0;
      finish_done_r <= 1'b0;
      smp_done_r    <= 1'b0;
    end else begin
      if (i_vox_done && (state_r == ST_READ)) vox_done_r <= 1'b1;
      if (i_finish_done && (state_r == ST_FINISH) && !finish_start_r) finish_done_r <= 1'b1;
      if (i_smp_done && (state_r == ST_SAMPLE) && !smp_start_r) smp_done_r <= 1'b1;
    end
  end

  // First error of the job, and the abort. Both hold from the end until the next start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r   <= ERR_NONE;
      aborted_r <= 1'b0;
    end else if (state_r == ST_IDLE) begin
      if (i_start) begin
        error_r   <= bad_job_r ? ERR_BAD_JOB : ERR_NONE;
        aborted_r <= 1'b0;
      end
    end else begin
      if ((error_r == ERR_NONE) && any_error) error_r <= cycle_error;
      if (abort_now && (state_nxt == ST_DRAIN)) aborted_r <= 1'b1;
    end
  end

  // Voxel count and start slot of the pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      voxels_r     <= '0;
      start_slot_r <= '0;
    end else if (state_r == ST_IDLE) begin
      voxels_r     <= '0;
      start_slot_r <= '0;
    end else if (i_vox_done && (state_r == ST_READ)) begin
      voxels_r     <= i_voxels;
      start_slot_r <= i_start_slot;
    end
  end

  // Sampling sizes: C, T = min(M, C) and s_0, the results, and the entry whose point the store
  // keeps. Their sources settle by the end of the voxel pass, before the finish pass and sampling
  // use them, so they are registered on every cycle, T a cycle after the comparison of M with C.
  assign entries = sample_mode ? i_job.count[SLOT_W:0] : voxels_r;
  assign short_take = (i_job.samples > WORD_W'(entries));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entries_r    <= '0;
      short_take_r <= 1'b0;
      take_r       <= '0;
      first_r      <= '0;
      short_r      <= 1'b0;
      result_r     <= '0;
      capture_r    <= '0;
    end else begin
      entries_r           <= entries;
      short_take_r        <= short_take;
      take_r              <= short_take_r ? entries_r : i_job.samples[SLOT_W:0];
      first_r             <= sample_mode ? i_job.start_index[SLOT_W-1:0] : start_slot_r;
      short_r             <= short_take_r && !sample_mode;
      result_r.voxels     <= voxel_mode ? voxels_r : '0;
      result_r.samples    <= sampling ? take_r : '0;
      result_r.short_flag <= sampling && short_r;
      capture_r           <= sample_mode ? i_job.start_index[SLOT_W-1:0] : start_slot_r;
    end
  end

  // Outputs
  assign o_busy          = busy_r;
  assign o_stop          = (state_r == ST_DRAIN);
  assign o_job_end       = end_r;
  assign o_job_error     = error_r;
  assign o_job_aborted   = aborted_r;
  assign o_result        = result_r;
  assign o_rd_start      = rd_start_r;
  assign o_vox_start     = vox_start_r;
  assign o_finish_start  = finish_start_r;
  assign o_smp_start     = smp_start_r;
  assign o_smp_entries   = entries_r;
  assign o_smp_count     = take_r;
  assign o_smp_first     = first_r;
  assign o_capture_index = capture_r;

  always_comb begin
    unique case (state_r)
      ST_CLEAR:  o_phase = PHASE_CLEAR;
      ST_READ:   o_phase = PHASE_READ;
      ST_FINISH: o_phase = PHASE_FINISH;
      ST_SAMPLE: o_phase = PHASE_SAMPLE;
      ST_FLUSH:  o_phase = PHASE_FLUSH;
      ST_DRAIN:  o_phase = PHASE_DRAIN;
      default:   o_phase = PHASE_IDLE;
    endcase
  end

`ifndef SYNTHESIS
  a_busy_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r == (state_r != ST_IDLE));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_job_still_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> $stable(i_job));
  a_bad_job_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && bad_job |=> state_r == ST_IDLE && !busy_r && end_r && error_r == ERR_BAD_JOB);
  a_vox_start_not_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vox_start_r |-> !i_clearing);
  a_vox_phase_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample_mode |-> state_r != ST_CLEAR && state_r != ST_FINISH);
  a_sample_phase_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job.mode == MODE_VOXEL |-> state_r != ST_SAMPLE);
  a_phase_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != state_nxt |-> state_nxt == ST_IDLE || state_nxt == ST_DRAIN ||
                               state_nxt > state_r);
  a_stop_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stop |-> busy_r);
  a_end_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_now |=> !busy_r && end_r);
  a_outcome_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_r |-> state_r == ST_IDLE && !busy_r && !i_start);
  a_result_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_r && error_r == ERR_NONE && !aborted_r |-> $stable(
      result_r
  ));
  a_abort_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_now |=> state_r == ST_DRAIN);
  a_take_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      smp_start_r |-> take_r != '0 && take_r <= entries_r && {1'b0, first_r} < entries_r);
  a_units_idle_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_now && state_r != ST_IDLE |-> i_rd_idle && i_wr_idle);
`endif

endmodule
