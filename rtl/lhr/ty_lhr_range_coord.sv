// Range to x, y and z

module ty_lhr_range_coord
  import ty_lhr_pkg::*;
  import ty_lhr_range_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_advance,

    input logic [OUT_SHIFT_W-1:0]             i_out_shift,
    input logic [   CHANNELS-1:0][TRIG_W-1:0] i_cos_el,
    input logic [   CHANNELS-1:0][TRIG_W-1:0] i_sin_el,
    input logic [       AZ_W-1:0]             i_azimuth,

    input logic                 i_valid,
    input logic [  RANGE_W-1:0] i_range,
    input logic [CHANNEL_W-1:0] i_channel,
    input logic [   SIDE_W-1:0] i_side,

    output logic                      o_valid,
    output logic signed [COORD_W-1:0] o_x,
    output logic signed [COORD_W-1:0] o_y,
    output logic signed [COORD_W-1:0] o_z,
    output logic                      o_clip,
    output logic        [ SIDE_W-1:0] o_side,
    output logic                      o_busy
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned RANGE_LO_W = RANGE_W / 2;
  localparam int unsigned RANGE_HI_W = RANGE_W - RANGE_LO_W;
  localparam int unsigned EL_PART_W = RANGE_HI_W + 1 + TRIG_W;
  localparam int unsigned EL_FULL_W = RANGE_W + 1 + TRIG_W;
  localparam int unsigned HZ_W = RANGE_W + 1;
  localparam int unsigned HZ_LO_W = HZ_W / 2;
  localparam int unsigned HZ_HI_W = HZ_W - HZ_LO_W;
  localparam int unsigned AZ_LO_PART_W = HZ_LO_W + 1 + TRIG_W;
  localparam int unsigned AZ_HI_PART_W = HZ_HI_W + TRIG_W;
  localparam int unsigned AZ_FULL_W = HZ_W + TRIG_W;
  localparam logic [AZ_W-1:0] QUARTER_TURN = AZ_W'(1 << (AZ_W - 2));

  typedef logic signed [EL_FULL_W-1:0] el_full_t;
  typedef logic signed [AZ_FULL_W-1:0] az_full_t;

  logic        [      STAGES-1:0] valid_r;
  logic        [      SIDE_W-1:0] side_r      [STAGES];

  // Stage 0: the channel's elevation and the azimuth code
  logic        [ OUT_SHIFT_W-1:0] out_shift_r;
  logic        [     RANGE_W-1:0] range_r;
  logic signed [      TRIG_W-1:0] cos_el_r;
  logic signed [      TRIG_W-1:0] sin_el_r;
  logic        [        AZ_W-1:0] azimuth_r;

  // Stage 1: elevation partial products
  logic signed [   EL_PART_W-1:0] hz_lo_r;
  logic signed [   EL_PART_W-1:0] hz_hi_r;
  logic signed [   EL_PART_W-1:0] z_lo_r;
  logic signed [   EL_PART_W-1:0] z_hi_r;

  // Stage 2: horizontal range, z and the azimuth's cos and sin
  el_full_t                       hz_full;
  el_full_t                       z_full;
  logic signed [        HZ_W-1:0] hz_r;
  el_full_t                       z_full_r;
  logic signed [      TRIG_W-1:0] cos_az;
  logic signed [      TRIG_W-1:0] sin_az;

  // Stage 3: azimuth partial products and z
  logic signed [AZ_LO_PART_W-1:0] x_lo_r;
  logic signed [AZ_HI_PART_W-1:0] x_hi_r;
  logic signed [AZ_LO_PART_W-1:0] y_lo_r;
  logic signed [AZ_HI_PART_W-1:0] y_hi_r;
  logic signed [     COORD_W-1:0] z_nxt;
  logic                           z_clip_nxt;
  logic signed [     COORD_W-1:0] z3_r;
  logic                           z_clip3_r;

  // Stage 4: x and y before the shift
  az_full_t                       x_full_r;
  az_full_t                       y_full_r;
  logic signed [     COORD_W-1:0] z4_r;
  logic                           z_clip4_r;

  // Stage 5: shift and saturate
  logic signed [     COORD_W-1:0] x_nxt;
  logic signed [     COORD_W-1:0] y_nxt;
  logic                           x_clip_nxt;
  logic                           y_clip_nxt;
  logic signed [     COORD_W-1:0] x_r;
  logic signed [     COORD_W-1:0] y_r;
  logic signed [     COORD_W-1:0] z_r;
  logic                           clip_r;

  // Shift right by 15 + OUT_SHIFT and saturate to int16
  function automatic logic [COORD_W:0] shift_saturate(logic signed [AZ_FULL_W-1:0] value,
                                                      logic [OUT_SHIFT_W-1:0] out_shift);
    logic signed [AZ_FULL_W-1:0] shifted;
    shifted = value >>> (TRIG_FRAC + 32'(out_shift));
    if (shifted > $signed(AZ_FULL_W'(2 ** (COORD_W - 1) - 1))) begin
      return {1'b1, 1'b0, {(COORD_W - 1) {1'b1}}};
    end
    if (shifted < -$signed(AZ_FULL_W'(2 ** (COORD_W - 1)))) begin
      return {1'b1, 1'b1, {(COORD_W - 1) {1'b0}}};
    end
    return {1'b0, shifted[COORD_W-1:0]};
  endfunction

  // Advance the valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else if (i_advance) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      side_r[0] <= i_side;
      for (int stage = 1; stage < STAGES; stage++) begin
        side_r[stage] <= side_r[stage-1];
      end
    end
  end

  // Copy the shift in every cycle, which holds while the engine runs
  always_ff @(posedge i_clk) begin
    out_shift_r <= i_out_shift;
  end

  // Select the channel's elevation
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      range_r   <= i_range;
      cos_el_r  <= i_cos_el[i_channel];
      sin_el_r  <= i_sin_el[i_channel];
      azimuth_r <= i_azimuth;
    end
  end

  // Multiply each half of the range by cos and sin of the elevation
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      hz_lo_r <= $signed({1'b0, range_r[RANGE_LO_W-1:0]}) * cos_el_r;
      hz_hi_r <= $signed({1'b0, range_r[RANGE_W-1:RANGE_LO_W]}) * cos_el_r;
      z_lo_r  <= $signed({1'b0, range_r[RANGE_LO_W-1:0]}) * sin_el_r;
      z_hi_r  <= $signed({1'b0, range_r[RANGE_W-1:RANGE_LO_W]}) * sin_el_r;
    end
  end

  // Look up sin and cos of the azimuth, cos being the sine a quarter turn on
  ty_lhr_range_sine u_sin (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_advance(i_advance),
      .i_code   (azimuth_r),
      .o_sine   (sin_az)
  );

  ty_lhr_range_sine u_cos (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_advance(i_advance),
      .i_code   (azimuth_r + QUARTER_TURN),
      .o_sine   (cos_az)
  );

  // Join the halves, hz = (range * COS_EL) >> 15
  assign hz_full = el_full_t'(hz_lo_r) + (el_full_t'(hz_hi_r) <<< RANGE_LO_W);
  assign z_full  = el_full_t'(z_lo_r) + (el_full_t'(z_hi_r) <<< RANGE_LO_W);

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      hz_r     <= HZ_W'(hz_full >>> TRIG_FRAC);
      z_full_r <= z_full;
    end
  end

  // Multiply each part of hz by cos and sin of the azimuth, and finish z
  assign {z_clip_nxt, z_nxt} = shift_saturate(az_full_t'(z_full_r), out_shift_r);

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      x_lo_r    <= $signed({1'b0, hz_r[HZ_LO_W-1:0]}) * cos_az;
      x_hi_r    <= $signed(hz_r[HZ_W-1:HZ_LO_W]) * cos_az;
      y_lo_r    <= $signed({1'b0, hz_r[HZ_LO_W-1:0]}) * sin_az;
      y_hi_r    <= $signed(hz_r[HZ_W-1:HZ_LO_W]) * sin_az;
      z3_r      <= z_nxt;
      z_clip3_r <= z_clip_nxt;
    end
  end

  // Join the parts
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      x_full_r  <= az_full_t'(x_lo_r) + (az_full_t'(x_hi_r) <<< HZ_LO_W);
      y_full_r  <= az_full_t'(y_lo_r) + (az_full_t'(y_hi_r) <<< HZ_LO_W);
      z4_r      <= z3_r;
      z_clip4_r <= z_clip3_r;
    end
  end

  // Shift and saturate x and y
  assign {x_clip_nxt, x_nxt} = shift_saturate(x_full_r, out_shift_r);
  assign {y_clip_nxt, y_nxt} = shift_saturate(y_full_r, out_shift_r);

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      x_r    <= x_nxt;
      y_r    <= y_nxt;
      z_r    <= z4_r;
      clip_r <= x_clip_nxt || y_clip_nxt || z_clip4_r;
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_x     = x_r;
  assign o_y     = y_r;
  assign o_z     = z_r;
  assign o_clip  = clip_r;
  assign o_side  = side_r[STAGES-1];
  assign o_busy  = |valid_r;

`ifndef SYNTHESIS
  // hz keeps its sign in 19 bits
  a_hz_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    valid_r[1] |-> el_full_t'(HZ_W'(hz_full >>> TRIG_FRAC)) == (hz_full >>> TRIG_FRAC));
`endif

endmodule
