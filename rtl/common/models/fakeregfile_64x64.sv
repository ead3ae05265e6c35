// Simulation model of fakeregfile_64x64

module fakeregfile_64x64 (
    input  logic                  rclk,
    input  logic                  wclk,
    input  logic                  ren_in,
    input  logic                  wen_in,
    input  logic [$clog2(64)-1:0] raddr_in,
    input  logic [$clog2(64)-1:0] waddr_in,
    input  logic [        64-1:0] wdata_in,
    input  logic [        64-1:0] wmask_in,
    output logic [        64-1:0] rdata_out
);

  logic [64-1:0] mem[64];

  // Write the bits whose mask bit is set
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read data changes only on a read
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
