// One-read one-write macro behaviour

module ty_fakeregfile_model #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    output logic [ WIDTH-1:0] rdata_out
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
    return wen_in !== 1'b0 && $isunknown({wen_in, waddr_in});
  endfunction
`endif

  // Write the bits whose mask bit is set
  always_ff @(posedge wclk) begin
    if (write_unknown()) begin
      for (int word = 0; word < DEPTH; word++) mem[word] <= 'x;
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The macro drives no defined word after a cycle with the read enable low, so a reader must
  // not expect its read data to hold.
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= undefined_word();
  end

endmodule
