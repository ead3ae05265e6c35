// Peak thresholds of a lane's channels

module ty_lhr_peak_thr
  import ty_lhr_pkg::*;
  import ty_lhr_peak_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic                                  i_start,
    input logic [LANE_CHANNELS-1:0][TOTAL_W-1:0] i_total,
    input logic [ WEIGHT_SUM_W-1:0]              i_weight_sum,
    input logic [      THR_K_W-1:0]              i_thr_k,
    input logic [  THR_FLOOR_W-1:0]              i_thr_floor,

    output logic [LANE_CHANNELS-1:0][THR_W-1:0] o_thr,
    output logic [LANE_CHANNELS-1:0]            o_thr_valid,
    output logic                                o_busy
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SELECT,
    ST_SCALE,
    ST_FILTER,
    ST_ROOT,
    ST_NOISE,
    ST_SUM
  } state_e;

  localparam logic [ROOT_STEP_W-1:0] LAST_STEP = ROOT_STEP_W'(ROOT_W - 1);
  localparam logic [LANE_CH_W-1:0] LAST_CHANNEL = LANE_CH_W'(LANE_CHANNELS - 1);
  localparam int unsigned PARTIAL_W = REMAINDER_W + 2;
  localparam int unsigned SCALE_LOW_W = AMBIENT_W + SCALED_SHIFT;
  localparam int unsigned SCALE_HIGH_W = AMBIENT_W + WEIGHT_SUM_W - SCALED_SHIFT;

  state_e                                     state_r;
  logic   [     LANE_CH_W-1:0]                channel_r;
  logic   [   ROOT_STEP_W-1:0]                step_r;
  logic   [ LANE_CHANNELS-1:0][AMBIENT_W-1:0] ambient_r;
  logic   [     AMBIENT_W-1:0]                channel_ambient_r;
  logic   [   SCALE_LOW_W-1:0]                scale_low_r;
  logic   [  SCALE_HIGH_W-1:0]                scale_high_r;
  logic   [FILT_AMBIENT_W-1:0]                filtered;
  logic   [FILT_AMBIENT_W-1:0]                filtered_r;
  logic   [    RADICAND_W-1:0]                radicand_r;
  logic   [   REMAINDER_W-1:0]                remainder_r;
  logic   [        ROOT_W-1:0]                root_r;
  logic   [     PARTIAL_W-1:0]                partial;
  logic   [     PARTIAL_W-1:0]                trial;
  logic                                       fits;
  logic   [       NOISE_W-1:0]                noise_r;
  logic   [ LANE_CHANNELS-1:0][    THR_W-1:0] thr_r;
  logic   [ LANE_CHANNELS-1:0]                thr_valid_r;

  // Sequence the four channels
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r     <= ST_IDLE;
      channel_r   <= '0;
      step_r      <= '0;
      thr_valid_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r     <= ST_SELECT;
            channel_r   <= '0;
            thr_valid_r <= '0;
          end
        end
        ST_SELECT: state_r <= ST_SCALE;
        ST_SCALE:  state_r <= ST_FILTER;
        ST_FILTER: begin
          state_r <= ST_ROOT;
          step_r  <= '0;
        end
        ST_ROOT: begin
          if (step_r == LAST_STEP) state_r <= ST_NOISE;
          step_r <= step_r + 1'b1;
        end
        ST_NOISE:  state_r <= ST_SUM;
        ST_SUM: begin
          thr_valid_r[channel_r] <= 1'b1;
          channel_r              <= channel_r + 1'b1;
          state_r                <= (channel_r == LAST_CHANNEL) ? ST_IDLE : ST_SELECT;
        end
        default:   state_r <= ST_IDLE;
      endcase
    end
  end

  // Take the ambient of each channel at the start of the pass
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      for (int channel = 0; channel < LANE_CHANNELS; channel++) begin
        ambient_r[channel] <= i_total[channel][TOTAL_W-1:AMBIENT_SHIFT];
      end
    end
  end

  // Select the channel's ambient a state ahead of the multiply to keep the select off its path
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SELECT) channel_ambient_r <= ambient_r[channel_r];
  end

  // Scale the ambient by the weight sum in two halves. The high half weighs 64, so it
  // passes the shift whole and only the low half is shifted.
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SCALE) begin
      scale_low_r <= SCALE_LOW_W'(channel_ambient_r) * SCALE_LOW_W'(i_weight_sum[SCALED_SHIFT-1:0]);
      scale_high_r <= SCALE_HIGH_W'(channel_ambient_r) *
          SCALE_HIGH_W'(i_weight_sum[WEIGHT_SUM_W-1:SCALED_SHIFT]);
    end
  end

  assign filtered = FILT_AMBIENT_W'(scale_high_r) + FILT_AMBIENT_W'(scale_low_r >> SCALED_SHIFT);

  // Restoring square root, one result bit a step from the top pair of the radicand
  assign partial = {remainder_r, radicand_r[RADICAND_W-1-:2]};
  assign trial   = PARTIAL_W'({root_r, 2'b01});
  assign fits    = partial >= trial;

  always_ff @(posedge i_clk) begin
    case (state_r)
      ST_FILTER: begin
        filtered_r  <= filtered;
        radicand_r  <= RADICAND_W'(filtered);
        remainder_r <= '0;
        root_r      <= '0;
      end
      ST_ROOT: begin
        radicand_r  <= radicand_r << 2;
        remainder_r <= REMAINDER_W'(fits ? partial - trial : partial);
        root_r      <= {root_r[ROOT_W-2:0], fits};
      end
      ST_NOISE: noise_r <= NOISE_W'(i_thr_k) * NOISE_W'(root_r);
      default:  ;
    endcase
  end

  // Add the filtered ambient, the noise term and the floor
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SUM) begin
      thr_r[channel_r] <= THR_W'(filtered_r) + THR_W'(noise_r >> NOISE_SHIFT) + THR_W'(i_thr_floor);
    end
  end

  assign o_thr       = thr_r;
  assign o_thr_valid = thr_valid_r;
  assign o_busy      = state_r != ST_IDLE;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_root_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    state_r == ST_NOISE |->
      (64'(root_r) * 64'(root_r) <= 64'(filtered_r)) &&
      ((64'(root_r) + 1) * (64'(root_r) + 1) > 64'(filtered_r)));
`endif

endmodule
