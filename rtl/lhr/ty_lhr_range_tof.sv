// Time of flight to range

module ty_lhr_range_tof
  import ty_lhr_pkg::*;
  import ty_lhr_range_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_advance,

    input logic [        TDC_W-1:0]                     i_gate_start,
    input logic [  BIN_SHIFT_W-1:0]                     i_bin_shift,
    input logic [RANGE_SCALE_W-1:0]                     i_range_scale,
    input logic [     CHANNELS-1:0][RANGE_OFFSET_W-1:0] i_range_offset,

    input logic                 i_valid,
    input logic [    BIN_W-1:0] i_bin,
    input logic [ SUBBIN_W-1:0] i_subbin,
    input logic [CHANNEL_W-1:0] i_channel,
    input logic [   SIDE_W-1:0] i_side,

    output logic               o_valid,
    output logic [RANGE_W-1:0] o_range,
    output logic               o_range_clip,
    output logic [ SIDE_W-1:0] o_side,
    output logic               o_busy
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned BIN_FRAC_W = BIN_W + SUBBIN_FRAC + 1;
  localparam int unsigned TOF_LO_W = (TOF_W + 1) / 2;
  localparam int unsigned TOF_HI_W = TOF_W - TOF_LO_W;
  localparam int unsigned SCALE_LO_W = RANGE_SCALE_W / 2;
  localparam int unsigned SCALE_HI_W = RANGE_SCALE_W - SCALE_LO_W;
  localparam int unsigned SUM_LO_W = TOF_LO_W + RANGE_SCALE_W;
  localparam int unsigned SUM_HI_W = TOF_HI_W + RANGE_SCALE_W;
  localparam int unsigned PRODUCT_W = TOF_W + RANGE_SCALE_W;
  localparam int unsigned DIFF_W = SCALED_W + 2;

  logic        [             STAGES-1:0] valid_r;
  logic        [             SIDE_W-1:0] side_r              [STAGES];
  logic        [          CHANNEL_W-1:0] channel_r           [     3];

  // Stage 1: time of flight
  logic        [              TDC_W-1:0] gate_start_r;
  logic        [        BIN_SHIFT_W-1:0] bin_shift_r;
  logic        [         BIN_FRAC_W-1:0] bin_frac;
  logic        [              TOF_W-1:0] tof_nxt;
  logic        [              TOF_W-1:0] tof_r;

  // Stage 2: products of the halves of t and of the scale
  logic        [      RANGE_SCALE_W-1:0] scale_r;
  logic        [TOF_LO_W+SCALE_LO_W-1:0] product_low_low_r;
  logic        [TOF_LO_W+SCALE_HI_W-1:0] product_low_high_r;
  logic        [TOF_HI_W+SCALE_LO_W-1:0] product_high_low_r;
  logic        [TOF_HI_W+SCALE_HI_W-1:0] product_high_high_r;

  // Stage 3: products of each half of t
  logic        [           SUM_LO_W-1:0] sum_lo_r;
  logic        [           SUM_HI_W-1:0] sum_hi_r;

  // Stage 4: scaled time and the channel offset
  // The product bits below the millimetre only carry into the scaled time
  // verilator lint_off UNUSEDSIGNAL
  logic        [          PRODUCT_W-1:0] product;
  // verilator lint_on UNUSEDSIGNAL
  logic        [           SCALED_W-1:0] scaled_r;
  logic signed [     RANGE_OFFSET_W-1:0] offset_r;

  // Stage 5: offset and clamp
  logic signed [             DIFF_W-1:0] diff;
  logic        [            RANGE_W-1:0] range_nxt;
  logic                                  clip_nxt;
  logic        [            RANGE_W-1:0] range_r;
  logic                                  clip_r;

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
      side_r[0]    <= i_side;
      channel_r[0] <= i_channel;
      for (int stage = 1; stage < STAGES; stage++) begin
        side_r[stage] <= side_r[stage-1];
      end
      for (int stage = 1; stage < 3; stage++) begin
        channel_r[stage] <= channel_r[stage-1];
      end
    end
  end

  // Copy the configuration in every cycle. It holds while the engine runs, and the copies keep
  // the port delay out of the adders and multipliers.
  always_ff @(posedge i_clk) begin
    gate_start_r <= i_gate_start;
    bin_shift_r  <= i_bin_shift;
    scale_r      <= i_range_scale;
  end

  // Compute t = (GATE_START << 6) + ((64 b + u) << BIN_SHIFT)
  assign bin_frac = (BIN_FRAC_W'(i_bin) << SUBBIN_FRAC) + BIN_FRAC_W'(i_subbin);
  assign tof_nxt  = (TOF_W'(gate_start_r) << SUBBIN_FRAC) + (TOF_W'(bin_frac) << bin_shift_r);

  always_ff @(posedge i_clk) begin
    if (i_advance) tof_r <= tof_nxt;
  end


  // Multiply the halves
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      product_low_low_r <= (TOF_LO_W + SCALE_LO_W)'(tof_r[TOF_LO_W-1:0]) * scale_r[SCALE_LO_W-1:0];
      product_low_high_r <= (TOF_LO_W + SCALE_HI_W)'(tof_r[TOF_LO_W-1:0]) *
          scale_r[RANGE_SCALE_W-1:SCALE_LO_W];
      product_high_low_r <= (TOF_HI_W + SCALE_LO_W)'(tof_r[TOF_W-1:TOF_LO_W]) *
          scale_r[SCALE_LO_W-1:0];
      product_high_high_r <= (TOF_HI_W + SCALE_HI_W)'(tof_r[TOF_W-1:TOF_LO_W]) *
          scale_r[RANGE_SCALE_W-1:SCALE_LO_W];
    end
  end

  // Join the products of each half of t
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      sum_lo_r <= SUM_LO_W'(product_low_low_r) + (SUM_LO_W'(product_low_high_r) << SCALE_LO_W);
      sum_hi_r <= SUM_HI_W'(product_high_low_r) + (SUM_HI_W'(product_high_high_r) << SCALE_LO_W);
    end
  end

  // Join the halves and drop the fraction
  assign product = PRODUCT_W'(sum_lo_r) + (PRODUCT_W'(sum_hi_r) << TOF_LO_W);

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      scaled_r <= product[PRODUCT_W-1:SCALE_SHIFT];
      offset_r <= i_range_offset[channel_r[2]];
    end
  end

  // Subtract the channel offset and clamp to the range field
  assign diff = $signed({2'b00, scaled_r}) - DIFF_W'(offset_r);

  always_comb begin
    range_nxt = diff[RANGE_W-1:0];
    clip_nxt  = 1'b0;
    if (diff < 0) begin
      range_nxt = '0;
      clip_nxt  = 1'b1;
    end else if (diff > $signed(DIFF_W'(RANGE_MAX))) begin
      range_nxt = RANGE_MAX;
      clip_nxt  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      range_r <= range_nxt;
      clip_r  <= clip_nxt;
    end
  end

  assign o_valid      = valid_r[STAGES-1];
  assign o_range      = range_r;
  assign o_range_clip = clip_r;
  assign o_side       = side_r[STAGES-1];
  assign o_busy       = |valid_r;

`ifndef SYNTHESIS
  a_clip_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    valid_r[STAGES-1] && clip_r |-> range_r == '0 || range_r == RANGE_MAX);
`endif

endmodule
