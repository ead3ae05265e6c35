// Pipelined restoring divider

module ty_lhr_range_div #(
    parameter int unsigned DIVIDEND_W = 29,
    parameter int unsigned DIVISOR_W = 23,
    parameter int unsigned QUOTIENT_W = 7,
    parameter int unsigned SIDE_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_advance,

    input logic                  i_valid,
    input logic [DIVIDEND_W-1:0] i_dividend,
    input logic [ DIVISOR_W-1:0] i_divisor,
    input logic [    SIDE_W-1:0] i_side,

    output logic                  o_valid,
    output logic [QUOTIENT_W-1:0] o_quotient,
    output logic [    SIDE_W-1:0] o_side,
    output logic                  o_busy
);

  localparam int unsigned SHIFTED_W = DIVISOR_W + QUOTIENT_W - 1;
  localparam int unsigned TRIAL_W = ((DIVIDEND_W > SHIFTED_W) ? DIVIDEND_W : SHIFTED_W) + 1;

  logic [ QUOTIENT_W-1:0] valid_r;
  logic [ DIVIDEND_W-1:0] remainder_r   [QUOTIENT_W];
  logic [ DIVISOR_W-1:0] divisor_r   [QUOTIENT_W];
  logic [ QUOTIENT_W-1:0] quotient_r   [QUOTIENT_W];
  logic [SIDE_W-1:0] side_r  [QUOTIENT_W];

  // One quotient bit a stage, most significant first
  for (genvar stage = 0; stage < QUOTIENT_W; stage++) begin : g_stage
    localparam int unsigned BIT = QUOTIENT_W - 1 - stage;

    logic                  valid_in;
    logic [DIVIDEND_W-1:0] remainder_in;
    logic [ DIVISOR_W-1:0] divisor_in;
    logic [QUOTIENT_W-1:0] quotient_in;
    logic [    SIDE_W-1:0] side_in;
    logic [   TRIAL_W-1:0] trial;
    logic                  fits;
    logic [DIVIDEND_W-1:0] remainder_nxt;
    logic [QUOTIENT_W-1:0] quotient_nxt;

    if (stage == 0) begin : g_first
      assign valid_in = i_valid;
      assign remainder_in = i_dividend;
      assign divisor_in = i_divisor;
      assign quotient_in = '0;
      assign side_in = i_side;
    end else begin : g_next
      assign valid_in = valid_r[stage-1];
      assign remainder_in = remainder_r[stage-1];
      assign divisor_in = divisor_r[stage-1];
      assign quotient_in = quotient_r[stage-1];
      assign side_in = side_r[stage-1];
    end

    // Subtract the shifted divisor and keep the difference when it is not negative
    assign trial   = TRIAL_W'(remainder_in) - (TRIAL_W'(divisor_in) << BIT);
    assign fits    = !trial[TRIAL_W-1];
    assign remainder_nxt = fits ? DIVIDEND_W'(trial) : remainder_in;
    assign quotient_nxt = quotient_in | (QUOTIENT_W'(fits) << BIT);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        valid_r[stage] <= 1'b0;
      end else if (i_advance) begin
        valid_r[stage] <= valid_in;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        remainder_r[stage] <= remainder_nxt;
        divisor_r[stage] <= divisor_in;
        quotient_r[stage] <= quotient_nxt;
        side_r[stage] <= side_in;
      end
    end
  end

  assign o_valid = valid_r[QUOTIENT_W-1];
  assign o_quotient = quotient_r[QUOTIENT_W-1];
  assign o_side = side_r[QUOTIENT_W-1];
  assign o_busy = |valid_r;

`ifndef SYNTHESIS
  // The dividend must sit below the divisor shifted past the quotient
  a_quotient_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_advance && i_valid && i_divisor != '0 |->
      (TRIAL_W + 1)'(i_dividend) < ((TRIAL_W + 1)'(i_divisor) << QUOTIENT_W));
  a_remainder_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    valid_r[QUOTIENT_W-1] && divisor_r[QUOTIENT_W-1] != '0 |->
      remainder_r[QUOTIENT_W-1] < DIVIDEND_W'(divisor_r[QUOTIENT_W-1]));
`endif

endmodule
