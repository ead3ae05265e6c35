// Pipelined restoring divider

module ty_lhr_range_div #(
    parameter int unsigned NUM_W  = 29,
    parameter int unsigned DEN_W  = 23,
    parameter int unsigned QUO_W  = 7,
    parameter int unsigned SIDE_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_advance,

    input logic              i_valid,
    input logic [ NUM_W-1:0] i_num,
    input logic [ DEN_W-1:0] i_den,
    input logic [SIDE_W-1:0] i_side,

    output logic              o_valid,
    output logic [ QUO_W-1:0] o_quo,
    output logic [SIDE_W-1:0] o_side,
    output logic              o_busy
);

  localparam int unsigned SHIFTED_W = DEN_W + QUO_W - 1;
  localparam int unsigned TRIAL_W = ((NUM_W > SHIFTED_W) ? NUM_W : SHIFTED_W) + 1;

  logic [ QUO_W-1:0] valid_r;
  logic [ NUM_W-1:0] rem_r   [QUO_W];
  logic [ DEN_W-1:0] den_r   [QUO_W];
  logic [ QUO_W-1:0] quo_r   [QUO_W];
  logic [SIDE_W-1:0] side_r  [QUO_W];

  // One quotient bit a stage, most significant first
  for (genvar stage = 0; stage < QUO_W; stage++) begin : g_stage
    localparam int unsigned BIT = QUO_W - 1 - stage;

    logic               valid_in;
    logic [  NUM_W-1:0] rem_in;
    logic [  DEN_W-1:0] den_in;
    logic [  QUO_W-1:0] quo_in;
    logic [ SIDE_W-1:0] side_in;
    logic [TRIAL_W-1:0] trial;
    logic               fits;
    logic [  NUM_W-1:0] rem_nxt;
    logic [  QUO_W-1:0] quo_nxt;

    if (stage == 0) begin : g_first
      assign valid_in = i_valid;
      assign rem_in   = i_num;
      assign den_in   = i_den;
      assign quo_in   = '0;
      assign side_in  = i_side;
    end else begin : g_next
      assign valid_in = valid_r[stage-1];
      assign rem_in   = rem_r[stage-1];
      assign den_in   = den_r[stage-1];
      assign quo_in   = quo_r[stage-1];
      assign side_in  = side_r[stage-1];
    end

    // Subtract the shifted divisor and keep the difference when it is not negative
    assign trial   = TRIAL_W'(rem_in) - (TRIAL_W'(den_in) << BIT);
    assign fits    = !trial[TRIAL_W-1];
    assign rem_nxt = fits ? NUM_W'(trial) : rem_in;
    assign quo_nxt = quo_in | (QUO_W'(fits) << BIT);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        valid_r[stage] <= 1'b0;
      end else if (i_advance) begin
        valid_r[stage] <= valid_in;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        rem_r[stage]  <= rem_nxt;
        den_r[stage]  <= den_in;
        quo_r[stage]  <= quo_nxt;
        side_r[stage] <= side_in;
      end
    end
  end

  assign o_valid = valid_r[QUO_W-1];
  assign o_quo   = quo_r[QUO_W-1];
  assign o_side  = side_r[QUO_W-1];
  assign o_busy  = |valid_r;

`ifndef SYNTHESIS
  // The dividend must sit below the divisor shifted past the quotient
  a_quotient_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_advance && i_valid && i_den != '0 |->
      (TRIAL_W + 1)'(i_num) < ((TRIAL_W + 1)'(i_den) << QUO_W));
  a_remainder_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    valid_r[QUO_W-1] && den_r[QUO_W-1] != '0 |-> rem_r[QUO_W-1] < NUM_W'(den_r[QUO_W-1]));
`endif

endmodule
