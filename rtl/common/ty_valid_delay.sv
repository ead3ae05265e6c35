// Valid delay line

module ty_valid_delay #(
  parameter int unsigned DEPTH = 4
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_valid,
  output logic [DEPTH-1:0] o_stage_valid
);

  logic [DEPTH-1:0] valid_r;

  // Shift one stage a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r[0] <= i_valid;
      for (int stage = 1; stage < DEPTH; stage++) valid_r[stage] <= valid_r[stage-1];
    end
  end

  assign o_stage_valid = valid_r;

`ifndef SYNTHESIS
  a_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> ##DEPTH o_stage_valid[DEPTH-1]);
  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stage_valid[DEPTH-1] |-> $past(i_valid, DEPTH));
`endif

endmodule
