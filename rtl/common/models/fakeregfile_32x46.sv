// Simulation model of fakeregfile_32x46

module fakeregfile_32x46 (
    input  logic                  rclk,
    input  logic                  wclk,
    input  logic                  ren_in,
    input  logic                  wen_in,
    input  logic [$clog2(32)-1:0] raddr_in,
    input  logic [$clog2(32)-1:0] waddr_in,
    input  logic [        46-1:0] wdata_in,
    input  logic [        46-1:0] wmask_in,
    output logic [        46-1:0] rdata_out
);

  logic [46-1:0] mem[32];

  // Write the bits whose mask bit is set
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read data changes only on a read
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
