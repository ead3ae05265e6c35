// Single-port RAM wrapper

module ty_ram_sp #(
  parameter int unsigned DATA_W = 32,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [DATA_W-1:0] i_wdata,
  output logic [DATA_W-1:0] o_rdata
);

  // One cycle read latency; read data holds until the next read
  logic [DATA_W-1:0] mem_r[DEPTH];
  logic [DATA_W-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem_r[i_addr] <= i_wdata;
      else rdata_r <= mem_r[i_addr];
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge i_clk) i_en |-> {1'b0, i_addr} < (ADDR_W + 1)'(DEPTH));
`endif

endmodule
