// Single-port macro behaviour

module ty_fakeram_model #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  localparam int unsigned PARTS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] mem[DEPTH];

`ifdef FORMAL
  // Left undriven, so the proof may take any word in every cycle
  logic [WIDTH-1:0] any_word;

  function automatic logic [WIDTH-1:0] undefined_word();
    return any_word;
  endfunction

  function automatic logic write_unknown();
    return 1'b0;
  endfunction
`else
  logic x_probe;

  // Holds x only where the simulator has four states
  assign x_probe = 1'bx;

  // Unknown in four states, a new random word in two
  function automatic logic [WIDTH-1:0] undefined_word();
    logic [WIDTH-1:0] word = '0;
    if ($isunknown(x_probe)) return 'x;
    for (int part = 0; part < PARTS; part++) word = WIDTH'({word, $urandom});
    return word;
  endfunction

  // A write may have hit an unknown address
  function automatic logic write_unknown();
    return ce_in !== 1'b0 && we_in !== 1'b0 && $isunknown({ce_in, we_in, addr_in});
  endfunction
`endif

  // The macro drives the old word of the address in a write cycle and no defined word after a
  // cycle with the chip enable low, so a reader must not expect its read data to hold.
  always_ff @(posedge clk) begin
    if (write_unknown()) begin
      for (int word = 0; word < DEPTH; word++) mem[word] <= 'x;
      rd_out <= 'x;
    end else if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= undefined_word();
    end
  end

endmodule
