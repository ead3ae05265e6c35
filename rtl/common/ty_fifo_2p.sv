// FIFO on a one-read one-write RAM

module ty_fifo_2p #(
    parameter  int unsigned DATA_W = 64,
    parameter  int unsigned DEPTH  = 32,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic              i_valid,
    output logic              o_ready,
    input  logic [DATA_W-1:0] i_data,

    output logic              o_valid,
    input  logic              i_ready,
    output logic [DATA_W-1:0] o_data,

    output logic [CNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_CNT_W = $clog2(HEAD_DEPTH + 1);

  logic [     PTR_W-1:0] wr_ptr_r;
  logic [     PTR_W-1:0] rd_ptr_r;
  logic [     CNT_W-1:0] stored_r;
  logic [     CNT_W-1:0] total_r;
  logic                  reading_r;

  logic                  push;
  logic                  bypass;
  logic                  ram_write;
  logic                  ram_read;
  logic [    DATA_W-1:0] ram_rdata;

  logic                  head_push;
  logic [    DATA_W-1:0] head_data;
  logic                  head_ready;
  logic                  head_pop;
  logic [HEAD_CNT_W-1:0] head_count;
  logic                  head_valid;

  assign o_ready = (total_r != CNT_W'(DEPTH)) && i_rst_n;
  assign push    = i_valid && o_ready;
  assign o_count = total_r;

  // Go straight to the head while nothing older waits in the RAM
  assign bypass    = push && (stored_r == '0) && !reading_r && head_ready;
  assign ram_write = push && !bypass;

  // Read ahead while the head and the word in flight leave room. The deep
  // head keeps one word a cycle flowing without a path from i_ready.
  assign ram_read  = (stored_r != '0) && (32'(head_count) + 32'(reading_r) < HEAD_DEPTH)
                  && i_rst_n;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  ty_ram_2p #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_write),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_data),
      .i_re   (ram_read),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata)
  );

  // Pointers and occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r  <= '0;
      rd_ptr_r  <= '0;
      stored_r  <= '0;
      total_r   <= '0;
      reading_r <= 1'b0;
    end else begin
      reading_r <= ram_read;
      if (ram_write) wr_ptr_r <= next_ptr(wr_ptr_r);
      if (ram_read) rd_ptr_r <= next_ptr(rd_ptr_r);
      stored_r <= stored_r + CNT_W'(ram_write) - CNT_W'(ram_read);
      total_r  <= total_r + CNT_W'(push) - CNT_W'(head_pop);
    end
  end

  // Head of the queue in flops
  assign head_push = bypass || reading_r;
  assign head_data = reading_r ? ram_rdata : i_data;
  assign head_pop  = o_valid && i_ready;
  assign o_valid   = head_valid && i_rst_n;

  ty_fifo #(
      .DATA_W(DATA_W),
      .DEPTH (HEAD_DEPTH)
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(head_push),
      .o_ready(head_ready),
      .i_data (head_data),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (o_data),
      .o_count(head_count)
  );

`ifndef SYNTHESIS
  a_head_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) head_push |-> head_ready);
  a_one_head_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(bypass && reading_r));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total_r <= CNT_W'(DEPTH));
  a_stored_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r <= total_r);
`endif

endmodule
