// Write master ordering harness

module fv_axi_wr
  import ty_pta_pkg::*;
(
  input logic                           i_clk,
  input logic                           i_rst_n,
  input logic                           i_flush,
  input logic     [WR_CLIENTS-1:0]      i_req_valid,
  input wr_req_t  [WR_CLIENTS-1:0]      i_req,
  input logic     [WR_CLIENTS-1:0]      i_beat_valid,
  input wr_beat_t [WR_CLIENTS-1:0]      i_beat,
  input logic                           i_awready,
  input logic                           i_wready,
  input logic                           i_bvalid,
  input logic     [AXI_ID_W-1:0]        i_bid,
  input logic     [1:0]                 i_bresp,
  input logic                           i_pick,
  input logic     [1:0]                 i_pick_client,
  input logic     [2:0]                 i_pick_beat
);

  localparam int unsigned CLIENT_W = $clog2(WR_CLIENTS);
  localparam int unsigned CNT_W = 6;
  localparam int unsigned BEATS_W = 8;
  localparam int unsigned SLICE_W = 2;
  localparam int unsigned STRB_SLICE_W = 1;
  localparam int unsigned ADDR_SLICE_W = 12;

  typedef enum logic [1:0] {
    T_IDLE,
    T_QUEUED,
    T_STREAM
  } track_e;

  logic [WR_CLIENTS-1:0] o_req_ready;
  logic [WR_CLIENTS-1:0] o_beat_ready;
  logic [WR_CLIENTS-1:0] o_done;
  logic [WR_CLIENTS-1:0] o_done_err;
  logic [WR_CLIENTS-1:0] o_pending;
  logic                  o_idle;
  logic                  o_err;
  logic                  awvalid;
  logic [AXI_ID_W-1:0]   awid;
  addr_t                 awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  wvalid;
  beat_t                 wdata;
  strb_t                 wstrb;
  logic                  wlast;
  logic                  bready;

  // Unit under proof
  ty_axi_wr u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flush        (i_flush),
    .i_req_valid    (i_req_valid),
    .o_req_ready    (o_req_ready),
    .i_req          (i_req),
    .i_beat_valid   (i_beat_valid),
    .o_beat_ready   (o_beat_ready),
    .i_beat         (i_beat),
    .o_done         (o_done),
    .o_done_err     (o_done_err),
    .o_pending      (o_pending),
    .o_idle         (o_idle),
    .o_err          (o_err),
    .o_m_axi_awvalid(awvalid),
    .i_m_axi_awready(i_awready),
    .o_m_axi_awid   (awid),
    .o_m_axi_awaddr (awaddr),
    .o_m_axi_awlen  (awlen),
    .o_m_axi_awsize (awsize),
    .o_m_axi_awburst(awburst),
    .o_m_axi_wvalid (wvalid),
    .i_m_axi_wready (i_wready),
    .o_m_axi_wdata  (wdata),
    .o_m_axi_wstrb  (wstrb),
    .o_m_axi_wlast  (wlast),
    .i_m_axi_bvalid (i_bvalid),
    .o_m_axi_bready (bready),
    .i_m_axi_bid    (i_bid),
    .i_m_axi_bresp  (i_bresp)
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

  // Handshakes seen at the ports
  logic [WR_CLIENTS-1:0] accept;
  logic [WR_CLIENTS-1:0] beat_fire;
  logic                  aw_shown_r;
  logic                  new_aw;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;

  assign accept    = i_req_valid & o_req_ready;
  assign beat_fire = i_beat_valid & o_beat_ready;
  assign new_aw    = awvalid && !aw_shown_r;
  assign aw_fire   = awvalid && i_awready;
  assign w_fire    = wvalid && i_wready;
  assign b_fire    = i_bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) aw_shown_r <= 1'b0;
    else aw_shown_r <= awvalid && !i_awready;
  end

  // Bursts of each client: accepted and not yet shown on AW, shown and not yet answered,
  // handshaken and not yet answered; beats each client still owes
  logic [WR_CLIENTS-1:0][CNT_W-1:0]   queued_r;
  logic [WR_CLIENTS-1:0][CNT_W-1:0]   shown_r;
  logic [WR_CLIENTS-1:0][CNT_W-1:0]   open_r;
  logic [WR_CLIENTS-1:0][BEATS_W-1:0] owed_r;
  logic [CNT_W-1:0]                   queued_total;
  logic [BEATS_W-1:0]                 w_owed_r;
  logic [BEATS_W-1:0]                 new_aw_beats;

  assign new_aw_beats = BEATS_W'(awlen) + 1'b1;

  always_comb begin
    queued_total = '0;
    for (int c = 0; c < WR_CLIENTS; c++) queued_total += queued_r[c];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
      shown_r  <= '0;
      open_r   <= '0;
      owed_r   <= '0;
      w_owed_r <= '0;
    end else begin
      for (int c = 0; c < WR_CLIENTS; c++) begin
        logic [CNT_W-1:0]   queued;
        logic [CNT_W-1:0]   shown;
        logic [BEATS_W-1:0] owed;
        queued = queued_r[c] + CNT_W'(accept[c]);
        shown  = shown_r[c];
        owed   = owed_r[c] - BEATS_W'(beat_fire[c]);
        if (accept[c]) owed += BEATS_W'(i_req[c].len) + 1'b1;
        if (new_aw && awid == AXI_ID_W'(c)) begin
          queued -= 1'b1;
          shown += 1'b1;
        end
        if (b_fire && i_bid == AXI_ID_W'(c)) shown -= 1'b1;
        if (i_flush) begin
          queued = '0;
          owed   = '0;
        end
        queued_r[c] <= queued;
        shown_r[c]  <= shown;
        owed_r[c]   <= owed;
        open_r[c]   <= open_r[c] + CNT_W'(aw_fire && awid == AXI_ID_W'(c))
                     - CNT_W'(b_fire && i_bid == AXI_ID_W'(c));
      end
      w_owed_r <= w_owed_r + (new_aw ? new_aw_beats : '0) - BEATS_W'(w_fire);
    end
  end

  // Follow one accepted burst, picked freely among the clients that hand one over, and one of
  // its beats. Bursts of one client leave on AW in the order they were handed over, so the
  // count ahead is of that client alone.
  track_e               track_r;
  logic [CLIENT_W-1:0]  t_client_r;
  logic [ADDR_SLICE_W-1:0] t_addr_r;
  logic [AXI_LEN_W-1:0] t_len_r;
  logic [2:0]           t_beat_r;
  logic [SLICE_W-1:0]   t_data_r;
  logic [STRB_SLICE_W-1:0] t_strb_r;
  logic [BEATS_W-1:0]   t_skip_r;
  logic [BEATS_W-1:0]   t_got_r;
  logic [CNT_W-1:0]     t_aw_ahead_r;
  logic [BEATS_W-1:0]   t_w_ahead_r;
  logic [BEATS_W-1:0]   t_w_index_r;
  logic                 t_start;
  logic                 t_collect;
  logic                 aw_ours;
  logic                 w_ours;
  logic [BEATS_W-1:0]   w_index;

  // A burst handed over in a flush cycle is dropped with the others, so it is not followed
  assign t_start   = (track_r == T_IDLE) && accept[i_pick_client] && i_pick && !i_flush;
  assign t_collect = (track_r == T_QUEUED) && beat_fire[t_client_r] && t_skip_r == '0 &&
                     t_got_r <= BEATS_W'(t_len_r);
  assign aw_ours   = (track_r == T_QUEUED) && new_aw && awid == AXI_ID_W'(t_client_r) &&
                     t_aw_ahead_r == '0;
  assign w_ours    = w_fire && (((track_r == T_STREAM) && t_w_ahead_r == '0) ||
                                (aw_ours && w_owed_r == '0));
  assign w_index   = (track_r == T_STREAM) ? t_w_index_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= T_IDLE;
    end else begin
      unique case (track_r)
        T_IDLE: begin
          if (t_start) begin
            track_r      <= T_QUEUED;
            t_client_r   <= i_pick_client;
            t_addr_r     <= i_req[i_pick_client].addr[ADDR_SLICE_W-1:0];
            t_len_r      <= i_req[i_pick_client].len;
            t_beat_r     <= i_pick_beat;
            t_skip_r     <= owed_r[i_pick_client] - BEATS_W'(beat_fire[i_pick_client]);
            t_got_r      <= '0;
            t_aw_ahead_r <= queued_r[i_pick_client] -
                            CNT_W'(new_aw && awid == AXI_ID_W'(i_pick_client));
          end
        end
        T_QUEUED: begin
          if (beat_fire[t_client_r]) begin
            if (t_skip_r != '0) t_skip_r <= t_skip_r - 1'b1;
            else if (t_collect) t_got_r <= t_got_r + 1'b1;
          end
          if (new_aw && awid == AXI_ID_W'(t_client_r) && t_aw_ahead_r != '0) begin
            t_aw_ahead_r <= t_aw_ahead_r - 1'b1;
          end
          if (aw_ours) begin
            track_r     <= (w_ours && t_len_r == '0) ? T_IDLE : T_STREAM;
            t_w_ahead_r <= w_owed_r - BEATS_W'(w_fire && !w_ours);
            t_w_index_r <= BEATS_W'(w_ours);
          end else if (i_flush) begin
            track_r <= T_IDLE;
          end
        end
        T_STREAM: begin
          if (w_fire && t_w_ahead_r != '0) t_w_ahead_r <= t_w_ahead_r - 1'b1;
          if (w_ours) begin
            t_w_index_r <= t_w_index_r + 1'b1;
            if (t_w_index_r == BEATS_W'(t_len_r)) track_r <= T_IDLE;
          end
        end
        default: track_r <= T_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (t_collect && t_got_r == BEATS_W'(t_beat_r)) begin
      t_data_r <= i_beat[t_client_r].data[SLICE_W-1:0];
      t_strb_r <= i_beat[t_client_r].strb[STRB_SLICE_W-1:0];
    end
  end

  // Clients ask for 1 to 8 beats; responses come only for handshaken bursts
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_client
    f_req_len :
    assume property (@(posedge i_clk) !i_rst_n || !i_req_valid[c] ||
                     i_req[c].len < AXI_LEN_W'(WR_MAX_BEATS));
  end
  f_b_expected :
  assume property (@(posedge i_clk) !i_rst_n || !i_bvalid ||
                   (i_bid < AXI_ID_W'(WR_CLIENTS) && open_r[i_bid[CLIENT_W-1:0]] != '0));

  // Order of bursts and beats, in the prover's form
`ifndef ACCOUNT_ONLY
  p_aw_buffered :
  assert property (@(posedge i_clk) !i_rst_n || !aw_ours || t_got_r == BEATS_W'(t_len_r) + 1'b1);
  p_aw_order :
  assert property (@(posedge i_clk) !i_rst_n || !aw_ours || (awid == AXI_ID_W'(t_client_r) &&
                   awaddr[ADDR_SLICE_W-1:0] == t_addr_r && awlen == t_len_r));
  p_w_last :
  assert property (@(posedge i_clk) !i_rst_n || !w_ours || wlast == (w_index == BEATS_W'(t_len_r)));
  p_w_data :
  assert property (@(posedge i_clk) !i_rst_n || !w_ours || w_index != BEATS_W'(t_beat_r) ||
                   (wdata[SLICE_W-1:0] == t_data_r && wstrb[STRB_SLICE_W-1:0] == t_strb_r));
`endif

  // Accounting of bursts and responses, in the prover's form
`ifndef ORDER_ONLY
  p_aw_known :
  assert property (@(posedge i_clk) !i_rst_n || !new_aw || queued_total != '0);
`ifndef COUNT_ONLY
  p_w_known :
  assert property (@(posedge i_clk) !i_rst_n || !wvalid || w_owed_r != '0 || new_aw);
  p_w_no_wait :
  assert property (@(posedge i_clk) !i_rst_n || w_owed_r == '0 || wvalid);
`endif
  p_idle :
  assert property (@(posedge i_clk) !i_rst_n || o_idle == (queued_r == '0 && shown_r == '0));
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_route
    p_pending :
    assert property (@(posedge i_clk) !i_rst_n ||
                     o_pending[c] == (queued_r[c] != '0 || shown_r[c] != '0));
    p_done :
    assert property (@(posedge i_clk) !past_valid || !i_rst_n || !$past(i_rst_n) ||
                     (o_done[c] == $past(b_fire && i_bid == AXI_ID_W'(c)) &&
                      o_done_err[c] == $past(b_fire && i_bid == AXI_ID_W'(c) && i_bresp[1])));
  end
`endif

  // Layout of the unit's counters, queues and buffer against the harness counts. The counts
  // and queues make the counting task inductive. The buffer layout is checked in simulation
  // only, because the induction step with it did not finish.
  localparam int unsigned BUF_DEPTH = 3 * WR_MAX_BEATS;
  localparam int unsigned BUF_PTR_W = $clog2(BUF_DEPTH);
  localparam int unsigned FILL_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned REQ_DEPTH = 2;
  localparam int unsigned AWQ_DEPTH = 4;
  localparam int unsigned BURST_W = CLIENT_W + AXI_ADDR_W + AXI_LEN_W;
  localparam int unsigned MAX_OUTSTANDING = 32;

  logic [BUF_DEPTH-1:0]                  buf_last;
  logic [REQ_DEPTH-1:0][BURST_W-1:0]     req_mem;
  logic [AWQ_DEPTH-1:0][BURST_W-1:0]     awq_mem;
  logic                                  account_ok;
  logic                                  queues_ok;
  logic                                  buffer_ok;

  for (genvar k = 0; k < BUF_DEPTH; k++) begin : g_buf
    assign buf_last[k] = u_dut.buf_r[k].last;
  end
  for (genvar k = 0; k < REQ_DEPTH; k++) begin : g_req
    assign req_mem[k] = u_dut.req_mem_r[k];
  end
  for (genvar k = 0; k < AWQ_DEPTH; k++) begin : g_awq
    assign awq_mem[k] = u_dut.u_aw_q.mem_r[k];
  end

  // Entry at an offset below twice the depth from a pointer, wrapping as the unit does
  function automatic logic [BUF_PTR_W-1:0] buf_at(logic [BUF_PTR_W-1:0] base,
                                                  logic [FILL_W+1:0] offset);
    logic [FILL_W+1:0] sum;
    sum = (FILL_W + 2)'(base) + offset;
    if (sum >= (FILL_W + 2)'(2 * BUF_DEPTH)) sum -= (FILL_W + 2)'(2 * BUF_DEPTH);
    else if (sum >= (FILL_W + 2)'(BUF_DEPTH)) sum -= (FILL_W + 2)'(BUF_DEPTH);
    return BUF_PTR_W'(sum);
  endfunction

  always_comb begin
    logic [WR_CLIENTS-1:0][CNT_W-1:0] in_queues;
    logic [CNT_W+1:0]                 issued_sum;
    logic [FILL_W+1:0]                req_beats;
    logic [FILL_W+1:0]                awq_beats;
    logic [FILL_W+1:0]                offset;
    logic [CNT_W-1:0]                 lasts;
    logic [BURST_W-1:0]               entry;
    logic [AXI_LEN_W-1:0]             len;

    // Bursts of each client waiting in the two queues
    in_queues  = '0;
    req_beats  = '0;
    awq_beats  = '0;
    queues_ok  = u_dut.req_count_r <= 2'(REQ_DEPTH) &&
                 u_dut.req_wr_ptr_r == 1'(u_dut.req_rd_ptr_r + u_dut.req_count_r) &&
                 u_dut.u_aw_q.count_r <= 3'(AWQ_DEPTH) &&
                 u_dut.u_aw_q.wr_ptr_r == 2'(u_dut.u_aw_q.rd_ptr_r + u_dut.u_aw_q.count_r);
    for (int j = 0; j < REQ_DEPTH; j++) begin
      entry = req_mem[1'(u_dut.req_rd_ptr_r + 1'(j))];
      if (2'(j) < u_dut.req_count_r) begin
        in_queues[entry[BURST_W-1-:CLIENT_W]] += 1'b1;
        req_beats += (FILL_W + 2)'(entry[AXI_LEN_W-1:0]) + 1'b1;
        queues_ok = queues_ok && entry[AXI_LEN_W-1:0] < AXI_LEN_W'(WR_MAX_BEATS);
      end
    end
    for (int j = 0; j < AWQ_DEPTH; j++) begin
      entry = awq_mem[2'(u_dut.u_aw_q.rd_ptr_r + 2'(j))];
      if (3'(j) < u_dut.u_aw_q.count_r) begin
        in_queues[entry[BURST_W-1-:CLIENT_W]] += 1'b1;
        awq_beats += (FILL_W + 2)'(entry[AXI_LEN_W-1:0]) + 1'b1;
        queues_ok = queues_ok && entry[AXI_LEN_W-1:0] < AXI_LEN_W'(WR_MAX_BEATS);
      end
    end

    // Counters against the harness and the queues
    issued_sum = '0;
    account_ok = queues_ok && u_dut.issued_total_r <= CNT_W'(MAX_OUTSTANDING) &&
                 (!aw_shown_r || awvalid) &&
                 u_dut.idle_r == (u_dut.queued_r == '0 && u_dut.issued_total_r == '0 &&
                                  u_dut.held_r == '0);
    for (int c = 0; c < WR_CLIENTS; c++) begin
      issued_sum += (CNT_W + 2)'(u_dut.issued_r[c]);
      account_ok = account_ok &&
                   u_dut.queued_r[c] == in_queues[c] &&
                   u_dut.issued_r[c] <= CNT_W'(MAX_OUTSTANDING) &&
                   shown_r[c] <= CNT_W'(MAX_OUTSTANDING) && open_r[c] <= CNT_W'(MAX_OUTSTANDING) &&
                   queued_r[c] == u_dut.queued_r[c] + CNT_W'(u_dut.held_r[c]) +
                                  CNT_W'(new_aw && awid == AXI_ID_W'(c)) &&
                   (!u_dut.held_r[c] || u_dut.held_req_r[c].len < AXI_LEN_W'(WR_MAX_BEATS)) &&
                   u_dut.issued_r[c] == shown_r[c] + CNT_W'(new_aw && awid == AXI_ID_W'(c)) &&
                   u_dut.issued_r[c] == open_r[c] + CNT_W'(awvalid && awid == AXI_ID_W'(c)) &&
                   u_dut.pending_r[c] == (u_dut.queued_r[c] != '0 || u_dut.issued_r[c] != '0 ||
                                          u_dut.held_r[c]);
    end
    account_ok = account_ok && issued_sum == (CNT_W + 2)'(u_dut.issued_total_r) &&
                 (!awvalid || awlen < 8'(WR_MAX_BEATS));

    // Buffer: committed beats, then the bursts waiting for their AW, then the burst being
    // collected, then the reserved room
    buffer_ok = BEATS_W'(u_dut.committed_r) == w_owed_r + (new_aw ? new_aw_beats : '0) &&
                u_dut.reserved_r <= FILL_W'(BUF_DEPTH) &&
                u_dut.written_r <= u_dut.reserved_r && u_dut.committed_r <= u_dut.written_r &&
                u_dut.rd_ptr_r < BUF_PTR_W'(BUF_DEPTH) &&
                u_dut.wr_ptr_r == buf_at(u_dut.rd_ptr_r, (FILL_W + 2)'(u_dut.written_r)) &&
                u_dut.commit_ptr_r == buf_at(u_dut.rd_ptr_r, (FILL_W + 2)'(u_dut.committed_r)) &&
                (FILL_W + 2)'(u_dut.written_r - u_dut.committed_r) ==
                  awq_beats + (FILL_W + 2)'(u_dut.beat_idx_r) &&
                (FILL_W + 2)'(u_dut.reserved_r - u_dut.committed_r) == awq_beats + req_beats &&
                (u_dut.req_count_r != '0 ?
                   u_dut.beat_idx_r <= req_mem[u_dut.req_rd_ptr_r][AXI_LEN_W-1:0] :
                   u_dut.beat_idx_r == '0);

    // Lasts in the committed beats, one a burst, the final beat among them
    lasts = '0;
    for (int j = 0; j < BUF_DEPTH; j++) begin
      if (FILL_W'(j) < u_dut.committed_r) lasts += CNT_W'(buf_last[buf_at(u_dut.rd_ptr_r, (FILL_W + 2)'(j))]);
    end
    buffer_ok = buffer_ok && lasts == u_dut.w_bursts_r &&
                (u_dut.committed_r == '0 ||
                 buf_last[buf_at(u_dut.rd_ptr_r, (FILL_W + 2)'(u_dut.committed_r) - 1'b1)]);

    // Lasts of the bursts waiting for their AW at their ends only, none in the open burst
    offset = (FILL_W + 2)'(u_dut.committed_r);
    for (int j = 0; j < AWQ_DEPTH; j++) begin
      entry = awq_mem[2'(u_dut.u_aw_q.rd_ptr_r + 2'(j))];
      len   = entry[AXI_LEN_W-1:0];
      if (3'(j) < u_dut.u_aw_q.count_r) begin
        for (int b = 0; b < WR_MAX_BEATS; b++) begin
          if (AXI_LEN_W'(b) <= len) begin
            buffer_ok = buffer_ok && buf_last[buf_at(u_dut.rd_ptr_r, offset + (FILL_W + 2)'(b))] ==
                                     (AXI_LEN_W'(b) == len);
          end
        end
        offset += (FILL_W + 2)'(len) + 1'b1;
      end
    end
    for (int b = 0; b < WR_MAX_BEATS; b++) begin
      if (AXI_LEN_W'(b) < u_dut.beat_idx_r) begin
        buffer_ok = buffer_ok && !buf_last[buf_at(u_dut.rd_ptr_r, offset + (FILL_W + 2)'(b))];
      end
    end
  end

`ifdef COUNT_ONLY
  h_account :
  assert property (@(posedge i_clk) !i_rst_n || account_ok);
`endif

`ifndef FORMAL
  // The same properties as concurrent assertions
  s_account :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) account_ok);
  s_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buffer_ok);
  s_aw_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_ours |-> t_got_r == BEATS_W'(t_len_r) + 1'b1);
  s_aw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_ours |-> awid == AXI_ID_W'(t_client_r) && awaddr[ADDR_SLICE_W-1:0] == t_addr_r &&
                awlen == t_len_r);
  s_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_ours |-> wlast == (w_index == BEATS_W'(t_len_r)));
  s_w_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_ours && w_index == BEATS_W'(t_beat_r) |->
      wdata[SLICE_W-1:0] == t_data_r && wstrb[STRB_SLICE_W-1:0] == t_strb_r);
  s_aw_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_aw |-> queued_total != '0);
  s_w_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wvalid && !new_aw |-> w_owed_r != '0);
  s_w_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_owed_r != '0 |-> wvalid);
  s_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle == (queued_r == '0 && shown_r == '0));
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_route_sva
    s_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pending[c] == (queued_r[c] != '0 || shown_r[c] != '0));
    s_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire && i_bid == AXI_ID_W'(c) |=> o_done[c] && o_done_err[c] == $past(i_bresp[1]));
    s_done_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(b_fire && i_bid == AXI_ID_W'(c)) |=> !o_done[c] && !o_done_err[c]);
  end
`endif

endmodule
