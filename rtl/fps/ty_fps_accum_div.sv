// Pipelined restoring divider, one divisor for several dividends

module ty_fps_accum_div #(
    parameter int unsigned AXES = 3,
    parameter int unsigned DIVIDEND_W = 37,
    parameter int unsigned DIVISOR_W = 21,
    parameter int unsigned QUOTIENT_W = 16,
    parameter int unsigned SIDE_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_advance,

    input logic                             i_valid,
    input logic [AXES-1:0][ DIVIDEND_W-1:0] i_dividend,
    input logic           [  DIVISOR_W-1:0] i_divisor,
    input logic           [     SIDE_W-1:0] i_side,

    output logic                            o_valid,
    output logic [AXES-1:0][QUOTIENT_W-1:0] o_quotient,
    output logic           [    SIDE_W-1:0] o_side,
    output logic                            o_busy
);

  localparam int unsigned LAST = QUOTIENT_W - 1;

  // Stage outputs, zero-extended to the widest remainder and quotient. The last stage keeps no
  // remainder and no divisor.
  logic [QUOTIENT_W-1:0]                                 valid_out;
  logic [      LAST-1:0][      AXES-1:0][DIVIDEND_W-1:0] remainder_out;
  logic [QUOTIENT_W-1:0][      AXES-1:0][QUOTIENT_W-1:0] quotient_out;
  logic [      LAST-1:0][ DIVISOR_W-1:0]                 divisor_out;
  logic [QUOTIENT_W-1:0][    SIDE_W-1:0]                 side_out;

  // One quotient bit a stage, most significant first. After the stage for bit b the remainder is
  // below the divisor shifted by b, so each stage keeps only the remainder bits it can still hold,
  // and the trial difference, between minus and plus that shifted divisor, needs one bit more.
  for (genvar stage = 0; stage < QUOTIENT_W; stage++) begin : g_stage
    localparam int unsigned BIT = LAST - stage;
    localparam int unsigned IN_W = (stage == 0) ? DIVIDEND_W : DIVISOR_W + BIT + 1;
    localparam int unsigned OUT_W = DIVISOR_W + BIT;
    localparam int unsigned TRIAL_W = OUT_W + 1;
    localparam int unsigned KNOWN_W = stage + 1;

    logic                                   valid_in;
    logic [     AXES-1:0][        IN_W-1:0] remainder_in;
    logic [DIVISOR_W-1:0]                   divisor_in;
    logic [   SIDE_W-1:0]                   side_in;
    logic [     AXES-1:0][     TRIAL_W-1:0] trial;
    logic [     AXES-1:0]                   fits;
    logic [     AXES-1:0][     KNOWN_W-1:0] quotient_nxt;
    logic                                   valid_r;
    logic [     AXES-1:0][     KNOWN_W-1:0] quotient_r;
    logic [   SIDE_W-1:0]                   side_r;

    // Take the previous stage, or the inputs
    if (stage == 0) begin : g_first
      assign valid_in     = i_valid;
      assign remainder_in = i_dividend;
      assign divisor_in   = i_divisor;
      assign side_in      = i_side;
      assign quotient_nxt = fits;
    end else begin : g_next
      assign valid_in   = valid_out[stage-1];
      assign divisor_in = divisor_out[stage-1];
      assign side_in    = side_out[stage-1];
      for (genvar axis = 0; axis < AXES; axis++) begin : g_axis_in
        assign remainder_in[axis] = remainder_out[stage-1][axis][IN_W-1:0];
        assign quotient_nxt[axis] = {quotient_out[stage-1][axis][KNOWN_W-2:0], fits[axis]};
      end
    end

    // Subtract the shifted divisor and keep the difference when it is not negative
    for (genvar axis = 0; axis < AXES; axis++) begin : g_axis
      assign trial[axis] = TRIAL_W'(remainder_in[axis]) - (TRIAL_W'(divisor_in) << BIT);
      assign fits[axis] = !trial[axis][TRIAL_W-1];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        valid_r <= 1'b0;
      end else if (i_advance) begin
        valid_r <= valid_in;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        quotient_r <= quotient_nxt;
        side_r     <= side_in;
      end
    end

    assign valid_out[stage] = valid_r;
    assign side_out[stage]  = side_r;
    for (genvar axis = 0; axis < AXES; axis++) begin : g_axis_out
      assign quotient_out[stage][axis] = QUOTIENT_W'(quotient_r[axis]);
    end

    // Keep the remainder and divisor for the next stage
    if (stage < LAST) begin : g_carry
      logic [     AXES-1:0][OUT_W-1:0] remainder_nxt;
      logic [     AXES-1:0][OUT_W-1:0] remainder_r;
      logic [DIVISOR_W-1:0]            divisor_r;

      for (genvar axis = 0; axis < AXES; axis++) begin : g_axis_keep
        assign remainder_nxt[axis] = fits[axis] ? OUT_W'(trial[axis]) : OUT_W'(remainder_in[axis]);
      end

      always_ff @(posedge i_clk) begin
        if (i_advance) begin
          remainder_r <= remainder_nxt;
          divisor_r   <= divisor_in;
        end
      end

      assign divisor_out[stage] = divisor_r;
      for (genvar axis = 0; axis < AXES; axis++) begin : g_axis_carry
        assign remainder_out[stage][axis] = DIVIDEND_W'(remainder_r[axis]);
      end
    end
  end

  assign o_valid    = valid_out[LAST];
  assign o_quotient = quotient_out[LAST];
  assign o_side     = side_out[LAST];
  assign o_busy     = |valid_out;

`ifndef SYNTHESIS
  // The dividend must sit below the divisor shifted past the quotient
  for (genvar axis = 0; axis < AXES; axis++) begin : g_check
    a_quotient_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_advance && i_valid |->
        i_divisor != '0
        && (DIVIDEND_W + QUOTIENT_W + 1)'(i_dividend[axis])
           < ((DIVIDEND_W + QUOTIENT_W + 1)'(i_divisor) << QUOTIENT_W));
  end
`endif

endmodule
