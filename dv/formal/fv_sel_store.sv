// Selection store index harness

module fv_sel_store
  import ty_kvc_pkg::*;
#(
  parameter int unsigned DATA_W = 4,
  localparam int unsigned DEPTH = SEL_STORE_DEPTH,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1),
  localparam int unsigned PTR_W = $clog2(DEPTH)
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_flush,
  input logic              i_valid,
  input logic [DATA_W-1:0] i_data,
  input logic              i_ready
);

  logic              o_ready;
  logic              o_valid;
  logic [DATA_W-1:0] o_data;
  logic [CNT_W-1:0]  o_count;

  // Unit under proof, with the depth of the cache's selection store. The pointers never see the
  // data, so a narrow word stands for the store's entries.
  ty_fifo #(
    .DATA_W(DATA_W),
    .DEPTH (DEPTH)
  ) u_dut (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(i_flush),
    .i_valid(i_valid),
    .o_ready(o_ready),
    .i_data (i_data),
    .o_valid(o_valid),
    .i_ready(i_ready),
    .o_data (o_data),
    .o_count(o_count)
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

  // Properties in the prover's form: once reset has been seen, both indices stay inside the
  // entries and the count never passes the depth, whatever the traffic, flushes and resets
  p_read_index :
  assert property (@(posedge i_clk) !past_valid || u_dut.rd_ptr_r < PTR_W'(DEPTH));
  p_write_index :
  assert property (@(posedge i_clk) !past_valid || u_dut.wr_ptr_r < PTR_W'(DEPTH));
  p_count :
  assert property (@(posedge i_clk) !past_valid || o_count <= CNT_W'(DEPTH));

`ifndef FORMAL
  // The same properties as concurrent assertions
  s_read_index :
  assert property (@(posedge i_clk) past_valid |-> u_dut.rd_ptr_r < PTR_W'(DEPTH));
  s_write_index :
  assert property (@(posedge i_clk) past_valid |-> u_dut.wr_ptr_r < PTR_W'(DEPTH));
  s_count :
  assert property (@(posedge i_clk) past_valid |-> o_count <= CNT_W'(DEPTH));
`endif

endmodule
