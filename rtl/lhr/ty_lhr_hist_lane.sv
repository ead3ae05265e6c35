// Histogram lane

module ty_lhr_hist_lane
  import ty_lhr_pkg::*;
#(
    localparam int unsigned BUF_W = $clog2(BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_inc_valid,
    input logic [     BUF_W-1:0] i_inc_buf,
    input logic [LANE_BIN_W-1:0] i_inc_bin,

    input  logic                                  i_accum_start,
    input  logic [  BUF_W-1:0]                    i_accum_buf,
    output logic [BUFFERS-1:0]                    o_accum_idle,
    output logic [BUFFERS-1:0][LANE_CHANNELS-1:0] o_sat,

    input logic                   i_clear_start,
    input logic                   i_clear_write,
    input logic [HIST_ADDR_W-1:0] i_clear_addr,

    input  logic             i_pass_start,
    input  logic [BUF_W-1:0] i_pass_buf,
    input  logic             i_pass_abort,
    output logic             o_pass_done,

    output logic                   o_word_valid,
    input  logic                   i_word_ready,
    output logic [HIST_WORD_W-1:0] o_word
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned IN_FLIGHT_W = OUT_CNT_W + 1;
  localparam logic [HIST_ADDR_W-1:0] LAST_WORD = HIST_ADDR_W'(HIST_WORDS - 1);

  typedef logic [HIST_ADDR_W-1:0] addr_t;
  typedef logic [HIST_WORD_W-1:0] word_t;
  typedef logic [BUF_W-1:0] buf_t;

  // Increment pipeline: A reads, B sees the RAM output, C adds and writes
  logic                                       a_valid_r;
  buf_t                                       a_buf_r;
  addr_t                                      a_addr_r;
  logic  [ WORD_BIN_W-1:0]                    a_sel_r;
  logic                                       b_valid_r;
  buf_t                                       b_buf_r;
  addr_t                                      b_addr_r;
  logic  [ WORD_BIN_W-1:0]                    b_sel_r;
  logic                                       c_valid_r;
  buf_t                                       c_buf_r;
  addr_t                                      c_addr_r;
  logic  [ WORD_BIN_W-1:0]                    c_sel_r;
  word_t                                      c_rdata_r;
  logic                                       c_fwd1_r;
  logic                                       c_fwd2_r;

  // Words written by the last two increments
  logic                                       w1_valid_r;
  buf_t                                       w1_buf_r;
  addr_t                                      w1_addr_r;
  word_t                                      w1_data_r;
  word_t                                      w2_data_r;

  logic                                       read_hazard;
  word_t                                      c_base;
  logic  [    COUNT_W-1:0]                    c_count;
  logic                                       c_full;
  word_t                                      c_wdata;

  logic  [    BUFFERS-1:0]                    idle_r;
  logic  [    BUFFERS-1:0][LANE_CHANNELS-1:0] sat_r;

  // Process pass: read, then zero behind the read, then into the output FIFO
  logic                                       pass_active_r;
  logic                                       pass_issued_r;
  buf_t                                       pass_buf_r;
  addr_t                                      pass_addr_r;
  logic                                       pass_done_r;
  logic                                       pass_read;
  logic                                       zero_valid_r;
  addr_t                                      zero_addr_r;
  logic                                       out_valid_r;
  word_t                                      out_data_r;
  logic  [  OUT_CNT_W-1:0]                    out_count;
  logic  [IN_FLIGHT_W-1:0]                    out_held;
  logic                                       out_ready;

  // RAM ports, one pair a buffer
  logic  [    BUFFERS-1:0]                    ram_we;
  addr_t [    BUFFERS-1:0]                    ram_waddr;
  word_t [    BUFFERS-1:0]                    ram_wdata;
  logic  [    BUFFERS-1:0]                    ram_re;
  addr_t [    BUFFERS-1:0]                    ram_raddr;
  word_t [    BUFFERS-1:0]                    ram_rdata;
  logic  [    BUFFERS-1:0]                    inc_read;
  logic  [    BUFFERS-1:0]                    inc_write;
  logic  [    BUFFERS-1:0]                    zero_write;
  logic  [    BUFFERS-1:0]                    pass_owns;

  // Register the increment. The clear start drops every increment still in flight, which can
  // only be left over from before a stop, so that none lands behind the clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_start) begin
      a_valid_r  <= 1'b0;
      b_valid_r  <= 1'b0;
      c_valid_r  <= 1'b0;
      w1_valid_r <= 1'b0;
    end else begin
      a_valid_r  <= i_inc_valid;
      b_valid_r  <= a_valid_r;
      c_valid_r  <= b_valid_r;
      w1_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a_buf_r   <= i_inc_buf;
    a_addr_r  <= i_inc_bin[LANE_BIN_W-1:WORD_BIN_W];
    a_sel_r   <= i_inc_bin[WORD_BIN_W-1:0];
    b_buf_r   <= a_buf_r;
    b_addr_r  <= a_addr_r;
    b_sel_r   <= a_sel_r;
    c_buf_r   <= b_buf_r;
    c_addr_r  <= b_addr_r;
    c_sel_r   <= b_sel_r;
    c_rdata_r <= ram_rdata[b_buf_r];
    w1_buf_r  <= c_buf_r;
    w1_addr_r <= c_addr_r;
    w1_data_r <= c_wdata;
    w2_data_r <= w1_data_r;
  end

  // Skip the read of a word that C writes in the same cycle, because the RAM macros leave
  // that read undefined. The younger increment takes the written word from w2 instead.
  assign read_hazard = c_valid_r && c_buf_r == a_buf_r && c_addr_r == a_addr_r;

  // Match B against the writes it will miss in the RAM
  always_ff @(posedge i_clk) begin
    c_fwd1_r <= c_valid_r && c_buf_r == b_buf_r && c_addr_r == b_addr_r;
    c_fwd2_r <= w1_valid_r && w1_buf_r == b_buf_r && w1_addr_r == b_addr_r;
  end

  // Add one to the bin, the newest forwarded word first
  always_comb begin
    c_base = c_fwd1_r ? w1_data_r : c_fwd2_r ? w2_data_r : c_rdata_r;
    c_count = c_base[c_sel_r*COUNT_W+:COUNT_W];
    c_full = c_count == COUNT_MAX;
    c_wdata = c_base;
    c_wdata[c_sel_r*COUNT_W+:COUNT_W] = c_full ? COUNT_MAX : c_count + 1'b1;
  end

  // Track increments of each buffer still in the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_start) begin
      idle_r <= '1;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        idle_r[b] <= !(i_inc_valid && i_inc_buf == buf_t'(b))
                  && !(a_valid_r && a_buf_r == buf_t'(b))
                  && !(b_valid_r && b_buf_r == buf_t'(b));
      end
    end
  end

  assign o_accum_idle = idle_r;

  // Mark a channel when an increment finds its bin full
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (i_accum_start && i_accum_buf == buf_t'(b)) begin
          sat_r[b] <= '0;
        end else if (c_valid_r && c_full && c_buf_r == buf_t'(b)) begin
          sat_r[b][c_addr_r[HIST_ADDR_W-1-:LANE_CH_W]] <= 1'b1;
        end
      end
    end
  end

  assign o_sat = sat_r;

  // Issue pass reads while the output FIFO has room for every word in flight
  assign out_held = IN_FLIGHT_W'(out_count) + IN_FLIGHT_W'(zero_valid_r) + IN_FLIGHT_W'(out_valid_r);
  assign pass_read = pass_active_r && !pass_issued_r && out_held < IN_FLIGHT_W'(OUT_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_abort) begin
      pass_active_r <= 1'b0;
      pass_issued_r <= 1'b0;
      pass_done_r   <= 1'b0;
      zero_valid_r  <= 1'b0;
      out_valid_r   <= 1'b0;
    end else begin
      zero_valid_r <= pass_read;
      out_valid_r  <= zero_valid_r;
      if (i_pass_start) begin
        pass_active_r <= 1'b1;
        pass_issued_r <= 1'b0;
        pass_done_r   <= 1'b0;
      end else begin
        if (pass_read && pass_addr_r == LAST_WORD) pass_issued_r <= 1'b1;
        if (zero_valid_r && zero_addr_r == LAST_WORD) begin
          pass_active_r <= 1'b0;
          pass_done_r   <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pass_start) begin
      pass_buf_r  <= i_pass_buf;
      pass_addr_r <= '0;
    end else if (pass_read) begin
      pass_addr_r <= pass_addr_r + 1'b1;
    end
    zero_addr_r <= pass_addr_r;
    out_data_r  <= ram_rdata[pass_buf_r];
  end

  assign o_pass_done = pass_done_r;

  // Hold words for the peak lane
  ty_fifo #(
      .DATA_W(HIST_WORD_W),
      .DEPTH (OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_pass_abort),
      .i_valid(out_valid_r),
      .o_ready(out_ready),
      .i_data (out_data_r),
      .o_valid(o_word_valid),
      .i_ready(i_word_ready),
      .o_data (o_word),
      .o_count(out_count)
  );

  // Route each buffer's ports to the increment pipeline, the pass or the clear, and leave the
  // RAMs alone in reset
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      pass_owns[b]  = pass_buf_r == buf_t'(b);
      inc_read[b]   = a_valid_r && a_buf_r == buf_t'(b) && !read_hazard;
      inc_write[b]  = c_valid_r && c_buf_r == buf_t'(b);
      zero_write[b] = zero_valid_r && pass_owns[b];
      ram_re[b]     = i_rst_n && (inc_read[b] || (pass_read && pass_owns[b]));
      ram_raddr[b]  = (pass_active_r && pass_owns[b]) ? pass_addr_r : a_addr_r;
      ram_we[b]     = i_rst_n && (inc_write[b] || zero_write[b] || i_clear_write);
      ram_waddr[b]  = i_clear_write ? i_clear_addr : zero_write[b] ? zero_addr_r : c_addr_r;
      ram_wdata[b]  = (i_clear_write || zero_write[b]) ? '0 : c_wdata;
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    ty_ram_2p #(
        .DATA_W(HIST_WORD_W),
        .DEPTH (HIST_WORDS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (ram_we[b]),
        .i_waddr(ram_waddr[b]),
        .i_wdata(ram_wdata[b]),
        .i_re   (ram_re[b]),
        .i_raddr(ram_raddr[b]),
        .o_rdata(ram_rdata[b])
    );
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer_check
    // One writer and one reader a buffer
    a_one_writer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {inc_write[b], zero_write[b], i_clear_write}
    ));
    a_one_reader :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(inc_read[b] && pass_read && pass_owns[b]));
    // A pass starts only on a drained buffer, and no increment meets it
    a_pass_start_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_start && i_pass_buf == buf_t'(b) |-> idle_r[b] && !(i_inc_valid && i_inc_buf == buf_t'(b)));
    a_no_inc_in_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_active_r && pass_owns[b] |-> !(i_inc_valid && i_inc_buf == buf_t'(b)));
    a_accum_start_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accum_start && i_accum_buf == buf_t'(b) |-> idle_r[b]);
  end
  a_no_inc_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear_write |-> !i_inc_valid && !a_valid_r && !b_valid_r && !c_valid_r);
  a_pass_not_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pass_start |-> !pass_active_r && !zero_valid_r);
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> out_ready);
  a_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid && !i_word_ready && !i_pass_abort |=> o_word_valid && $stable(
      o_word
  ));
`endif

endmodule
