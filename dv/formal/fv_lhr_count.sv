// Histogram count exactness harness

module fv_lhr_count
  import ty_lhr_pkg::*;
#(
  localparam int unsigned BUF_W = $clog2(BUFFERS)
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_inc_valid,
  input logic [BUF_W-1:0]       i_inc_buf,
  input logic [LANE_BIN_W-1:0]  i_inc_bin,
  input logic                   i_accum_start,
  input logic [BUF_W-1:0]       i_accum_buf,
  input logic                   i_clear_start,
  input logic                   i_pass_start,
  input logic [BUF_W-1:0]       i_pass_buf,
  input logic                   i_pass_abort,
  input logic                   i_word_ready,
  input logic [BUF_W-1:0]       i_pick_buf,
  input logic [LANE_BIN_W-1:0]  i_pick_bin
);

  localparam logic [HIST_ADDR_W-1:0] LAST_WORD = HIST_ADDR_W'(HIST_WORDS - 1);

  logic [BUFFERS-1:0]                    accum_idle;
  logic [BUFFERS-1:0][LANE_CHANNELS-1:0] sat;
  logic                                  pass_done;
  logic                                  word_valid;
  logic [HIST_WORD_W-1:0]                word;

  // Clear pass counter, as the histogram drives every lane
  logic                   clear_active_r;
  logic [HIST_ADDR_W-1:0] clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clear_active_r <= 1'b0;
    else if (i_clear_start) clear_active_r <= 1'b1;
    else if (clear_active_r && clear_addr_r == LAST_WORD) clear_active_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (i_clear_start) clear_addr_r <= '0;
    else if (clear_active_r) clear_addr_r <= clear_addr_r + 1'b1;
  end

  // Unit under proof
  ty_lhr_hist_lane u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_inc_valid  (i_inc_valid),
    .i_inc_buf    (i_inc_buf),
    .i_inc_bin    (i_inc_bin),
    .i_accum_start(i_accum_start),
    .i_accum_buf  (i_accum_buf),
    .o_accum_idle (accum_idle),
    .o_sat        (sat),
    .i_clear_start(i_clear_start),
    .i_clear_write(clear_active_r),
    .i_clear_addr (clear_addr_r),
    .i_pass_start (i_pass_start),
    .i_pass_buf   (i_pass_buf),
    .i_pass_abort (i_pass_abort),
    .o_pass_done  (pass_done),
    .o_word_valid (word_valid),
    .i_word_ready (i_word_ready),
    .o_word       (word)
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  // Passes, the words they still owe, and the increments of the last three cycles
  logic [BUFFERS-1:0] in_pass_r;
  logic [HIST_ADDR_W+1:0] owed_r;
  logic [2:0]         inc_valid_r;
  logic [2:0][BUF_W-1:0] inc_buf_r;
  logic [BUFFERS-1:0] recent;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pass_r   <= '0;
      inc_valid_r <= '0;
      owed_r      <= '0;
    end else begin
      if (i_pass_abort) owed_r <= '0;
      else if (i_pass_start) owed_r <= (HIST_ADDR_W + 2)'(HIST_WORDS);
      else if (word_valid && i_word_ready) owed_r <= owed_r - 1'b1;
      inc_valid_r <= {inc_valid_r[1:0], i_inc_valid && !i_clear_start};
      if (i_clear_start) inc_valid_r <= '0;
      if (i_pass_abort) in_pass_r <= '0;
      else if (i_pass_start) in_pass_r <= BUFFERS'(1) << i_pass_buf;
      else if (pass_done) in_pass_r <= '0;
    end
    inc_buf_r <= {inc_buf_r[1:0], i_inc_buf};
  end

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      recent[b] = 1'b0;
      for (int k = 0; k < 3; k++) begin
        if (inc_valid_r[k] && inc_buf_r[k] == BUF_W'(b)) recent[b] = 1'b1;
      end
    end
  end

  // Callers, as the buffer ownership proof and the histogram's own assertions state them: no
  // increment to a buffer in its pass, a pass starts on a drained buffer once the peak lane has
  // taken every word of the last one, and the clear pass runs alone. The chosen bin is a free
  // constant.
  // Check them at the clock edge, so that the simulation sees no glitch of the same cycle
  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) assume (!i_clear_start && !i_pass_start && !i_pass_abort);
    if (i_inc_valid) assume (!in_pass_r[i_inc_buf] && !clear_active_r && !i_clear_start);
    if (i_pass_start) begin
      assume (in_pass_r == '0 && owed_r == '0 && !clear_active_r && !i_clear_start && !i_pass_abort);
      assume (!recent[i_pass_buf] && !(i_inc_valid && i_inc_buf == i_pass_buf));
    end
    if (clear_active_r) assume (!i_clear_start && in_pass_r == '0 && inc_valid_r == '0);
  end

  always_ff @(posedge i_clk) begin
    if (past_valid) assume (i_pick_buf == $past(i_pick_buf) && i_pick_bin == $past(i_pick_bin));
  end

  // Shadow count of the chosen bin, known once the clear pass has zeroed its word
  logic [HIST_ADDR_W-1:0] pick_addr;
  logic [WORD_BIN_W-1:0]  pick_sel;
  logic                   pick_inc;
  logic [COUNT_W-1:0]     count_r;
  logic                   known_r;
  logic [COUNT_W-1:0]     snap_r;
  logic                   snap_known_r;
  logic                   snap_pass_r;
  logic [HIST_ADDR_W:0]   sent_r;
  logic [COUNT_W-1:0]     word_count;

  assign pick_addr  = i_pick_bin[LANE_BIN_W-1:WORD_BIN_W];
  assign pick_sel   = i_pick_bin[WORD_BIN_W-1:0];
  assign pick_inc   = i_inc_valid && i_inc_buf == i_pick_buf && i_inc_bin == i_pick_bin;
  function automatic logic [COUNT_W-1:0] pick_field(logic [HIST_WORD_W-1:0] value);
    return value[pick_sel*COUNT_W+:COUNT_W];
  endfunction

  assign word_count = pick_field(word);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r     <= 1'b0;
      snap_pass_r <= 1'b0;
    end else begin
      if (i_clear_start) begin
        known_r <= 1'b0;
      end else if (clear_active_r && clear_addr_r == pick_addr) begin
        known_r <= 1'b1;
        count_r <= '0;
      end else if (i_pass_start && i_pass_buf == i_pick_buf) begin
        count_r <= '0;
      end else if (pick_inc && count_r != COUNT_MAX) begin
        count_r <= count_r + 1'b1;
      end

      if (i_pass_abort) begin
        snap_pass_r <= 1'b0;
        if (in_pass_r[i_pick_buf]) known_r <= 1'b0;
      end else if (i_pass_start && i_pass_buf == i_pick_buf) begin
        snap_pass_r  <= 1'b1;
        snap_r       <= count_r;
        snap_known_r <= known_r && !i_clear_start;
        sent_r       <= '0;
      end else if (snap_pass_r && word_valid && i_word_ready) begin
        sent_r <= sent_r + 1'b1;
        if (sent_r == (HIST_ADDR_W + 1)'(LAST_WORD)) snap_pass_r <= 1'b0;
      end
    end
  end

  // Properties in the prover's form
  p_count :
  assert property (@(posedge i_clk) !i_rst_n || !snap_pass_r || !snap_known_r || !word_valid ||
                   sent_r != {1'b0, pick_addr} || word_count == snap_r);
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    p_read_write :
    assert property (@(posedge i_clk) !i_rst_n ||
                     !(u_dut.ram_we[b] && u_dut.ram_re[b] && u_dut.ram_waddr[b] == u_dut.ram_raddr[b]));
`ifndef FORMAL
    s_read_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(u_dut.ram_we[b] && u_dut.ram_re[b] && u_dut.ram_waddr[b] == u_dut.ram_raddr[b]));
`endif
  end

  // Helper invariants. The newest value of the chosen bin is the RAM word, or the word that C
  // writes in this cycle, and the shadow adds the increments of the bin still in A and B. C's
  // base word equals the RAM word it replaces. During the chosen buffer's pass the bin keeps
  // the snapshot until its zero lands, and every read word on its way to the port sits at its
  // place in the pass.
  localparam int unsigned WIDE_W = COUNT_W + 2;

  logic [HIST_WORD_W-1:0] mem_pick;
  logic [HIST_WORD_W-1:0] mem_c;
  logic [HIST_WORD_W-1:0] rdata_pick;
  logic [HIST_WORD_W-1:0] mem_b;
  logic [HIST_WORD_W-1:0] mem_w1;
  logic [HIST_WORD_W-1:0] rdata_b;
  logic                   a_hit;
  logic                   b_hit;
  logic                   c_word;
  logic [COUNT_W-1:0]     latest;
  logic [WIDE_W-1:0]      pending;
  logic [COUNT_W-1:0]     expect_count;
  logic                   pick_pass;
  logic                   pick_zeroed;
  logic [HIST_ADDR_W:0]   reads;
  logic [HIST_ADDR_W:0]   out_index;
  logic [HIST_ADDR_W:0]   zero_index;
  logic [3:0]             fifo_ok;

  assign mem_pick   = (i_pick_buf == '0) ? u_dut.g_buffer[0].u_ram.g_flops.mem_r[pick_addr] :
                                           u_dut.g_buffer[1].u_ram.g_flops.mem_r[pick_addr];
  assign mem_c      = (u_dut.c_buf_r == '0) ? u_dut.g_buffer[0].u_ram.g_flops.mem_r[u_dut.c_addr_r] :
                                              u_dut.g_buffer[1].u_ram.g_flops.mem_r[u_dut.c_addr_r];
  assign mem_b      = (u_dut.b_buf_r == '0) ? u_dut.g_buffer[0].u_ram.g_flops.mem_r[u_dut.b_addr_r] :
                                              u_dut.g_buffer[1].u_ram.g_flops.mem_r[u_dut.b_addr_r];
  assign mem_w1     = (u_dut.w1_buf_r == '0) ?
                      u_dut.g_buffer[0].u_ram.g_flops.mem_r[u_dut.w1_addr_r] :
                      u_dut.g_buffer[1].u_ram.g_flops.mem_r[u_dut.w1_addr_r];
  assign rdata_b    = (u_dut.b_buf_r == '0) ? u_dut.g_buffer[0].u_ram.g_flops.rdata_r :
                                              u_dut.g_buffer[1].u_ram.g_flops.rdata_r;
  assign rdata_pick = (i_pick_buf == '0) ? u_dut.g_buffer[0].u_ram.g_flops.rdata_r :
                                           u_dut.g_buffer[1].u_ram.g_flops.rdata_r;
  assign a_hit  = u_dut.a_valid_r && u_dut.a_buf_r == i_pick_buf && u_dut.a_addr_r == pick_addr &&
                  u_dut.a_sel_r == pick_sel;
  assign b_hit  = u_dut.b_valid_r && u_dut.b_buf_r == i_pick_buf && u_dut.b_addr_r == pick_addr &&
                  u_dut.b_sel_r == pick_sel;
  assign c_word = u_dut.c_valid_r && u_dut.c_buf_r == i_pick_buf && u_dut.c_addr_r == pick_addr;
  assign latest = c_word ? pick_field(u_dut.c_wdata) : pick_field(mem_pick);
  assign pending = WIDE_W'(latest) + WIDE_W'(a_hit) + WIDE_W'(b_hit);
  assign expect_count = (pending > WIDE_W'(COUNT_MAX)) ? COUNT_MAX : pending[COUNT_W-1:0];

  assign pick_pass   = u_dut.pass_active_r && u_dut.pass_buf_r == i_pick_buf;
  assign reads       = u_dut.pass_issued_r ? (HIST_ADDR_W + 1)'(HIST_WORDS) :
                                             {1'b0, u_dut.pass_addr_r};
  assign pick_zeroed = reads > {1'b0, pick_addr} &&
                       !(u_dut.zero_valid_r && u_dut.zero_addr_r == pick_addr);
  assign out_index   = sent_r + (HIST_ADDR_W + 1)'(u_dut.out_count);
  assign zero_index  = out_index + (HIST_ADDR_W + 1)'(u_dut.out_valid_r);

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      fifo_ok[i] = 3'(i) >= u_dut.out_count ||
                   sent_r + (HIST_ADDR_W + 1)'(i) != {1'b0, pick_addr} ||
                   pick_field(u_dut.u_out_fifo.mem_r[u_dut.u_out_fifo.rd_ptr_r+2'(i)]) == snap_r;
    end
  end

  h_base :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!u_dut.c_valid_r || u_dut.c_base == mem_c) &&
                    (!u_dut.w1_valid_r || u_dut.w1_data_r == mem_w1) &&
                    (!u_dut.b_valid_r ||
                     (u_dut.c_valid_r && u_dut.c_buf_r == u_dut.b_buf_r &&
                      u_dut.c_addr_r == u_dut.b_addr_r) ||
                     (u_dut.w1_valid_r && u_dut.w1_buf_r == u_dut.b_buf_r &&
                      u_dut.w1_addr_r == u_dut.b_addr_r) ||
                     rdata_b == mem_b)));
  h_pass :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!u_dut.zero_valid_r ||
                     (u_dut.pass_active_r && u_dut.pass_addr_r == u_dut.zero_addr_r + 1'b1 &&
                      u_dut.pass_issued_r == (u_dut.zero_addr_r == LAST_WORD))) &&
                    !(u_dut.pass_active_r && u_dut.pass_done_r) &&
                    !(u_dut.pass_active_r && u_dut.pass_issued_r && !u_dut.zero_valid_r) &&
                    (!u_dut.pass_issued_r || u_dut.pass_addr_r == '0) &&
                    (in_pass_r == '0 || in_pass_r == BUFFERS'(1) << u_dut.pass_buf_r) &&
                    (!u_dut.pass_active_r || in_pass_r != '0) &&
                    (u_dut.pass_active_r || u_dut.pass_done_r || in_pass_r == '0) &&
                    u_dut.out_count <= 3'd4 &&
                    u_dut.u_out_fifo.wr_ptr_r == u_dut.u_out_fifo.rd_ptr_r + 2'(u_dut.out_count) &&
                    ((u_dut.pass_active_r || u_dut.pass_done_r) ?
                     {1'b0, owed_r} == (HIST_ADDR_W + 2)'(HIST_WORDS) - (HIST_ADDR_W + 2)'(reads) +
                                       (HIST_ADDR_W + 2)'(u_dut.zero_valid_r) +
                                       (HIST_ADDR_W + 2)'(u_dut.out_valid_r) +
                                       (HIST_ADDR_W + 2)'(u_dut.out_count) :
                     (owed_r == '0 && u_dut.out_count == '0 && !u_dut.out_valid_r &&
                      !u_dut.zero_valid_r))));
  h_shadow :
  assert property (@(posedge i_clk) !i_rst_n || !known_r || (pick_pass && !pick_zeroed) ||
                   count_r == expect_count);
  h_snapshot :
  assert property (@(posedge i_clk) !i_rst_n || !pick_pass ||
                   (snap_pass_r && !a_hit && !b_hit && !c_word && count_r == '0 &&
                    (pick_zeroed || !snap_known_r || pick_field(mem_pick) == snap_r)));
  h_stream :
  assert property (@(posedge i_clk) !i_rst_n || !snap_pass_r ||
                   (u_dut.pass_buf_r == i_pick_buf && !u_dut.pass_done_r == u_dut.pass_active_r &&
                    (!u_dut.pass_done_r || (u_dut.pass_issued_r && !u_dut.zero_valid_r)) &&
                    {1'b0, owed_r} == (HIST_ADDR_W + 2)'(HIST_WORDS) - (HIST_ADDR_W + 2)'(sent_r) &&
                    reads == zero_index + (HIST_ADDR_W + 1)'(u_dut.zero_valid_r) &&
                    sent_r <= (HIST_ADDR_W + 1)'(LAST_WORD) &&
                    (!snap_known_r ||
                     (fifo_ok == '1 &&
                      (!u_dut.out_valid_r || out_index != {1'b0, pick_addr} ||
                       pick_field(u_dut.out_data_r) == snap_r) &&
                      (!u_dut.zero_valid_r || zero_index != {1'b0, pick_addr} ||
                       pick_field(rdata_pick) == snap_r)))));

`ifndef FORMAL
  // The same properties as concurrent assertions
  s_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snap_pass_r && snap_known_r && word_valid && sent_r == {1'b0, pick_addr} |-> word_count == snap_r);
`endif

endmodule
