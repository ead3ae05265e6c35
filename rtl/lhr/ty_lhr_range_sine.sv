// Sine of an azimuth code from the quarter-wave table

module ty_lhr_range_sine
  import ty_lhr_pkg::*;
  import ty_lhr_sine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,

    input logic [AZ_W-1:0] i_code,

    output logic signed [TRIG_W-1:0] o_sine
);

  localparam int unsigned QUARTER_W = AZ_W - 2;
  localparam logic [SINE_INDEX_W-1:0] QUARTER = SINE_INDEX_W'(1 << QUARTER_W);

  logic        [SINE_INDEX_W-1:0] index_nxt;
  logic        [SINE_INDEX_W-1:0] index_r;
  logic                           negate_r;
  logic        [      SINE_W-1:0] magnitude;
  logic signed [      TRIG_W-1:0] sine_r;

  // Mirror the index in quadrants 1 and 3, negate in quadrants 2 and 3
  assign index_nxt = i_code[QUARTER_W] ? QUARTER - SINE_INDEX_W'(i_code[QUARTER_W-1:0])
                                        : SINE_INDEX_W'(i_code[QUARTER_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      index_r  <= index_nxt;
      negate_r <= i_code[AZ_W-1];
    end
  end

  // Look up and apply the sign. Index 1024 is read apart, so no read can pass the table's end.
  assign magnitude = index_r[QUARTER_W] ? SINE_TABLE[SINE_ENTRIES-1]
                                        : SINE_TABLE[{1'b0, index_r[QUARTER_W-1:0]}];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      sine_r <= negate_r ? -$signed(TRIG_W'(magnitude)) : $signed(TRIG_W'(magnitude));
    end
  end

  assign o_sine = sine_r;

`ifndef SYNTHESIS
  // The table ends at a quarter turn. Bubbles from an unknown start carry unknown codes, which
  // index nothing, so only known codes are checked.
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_advance && !$isunknown(i_code) |-> index_nxt <= QUARTER);
`endif

endmodule
