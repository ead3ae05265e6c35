// Ring writer publication harness

module fv_lhr_wr
  import ty_lhr_pkg::*;
#(
  parameter int unsigned BOUND = 160
) (
  input logic                           i_clk,
  input logic                           i_rst_n,
  input logic                           i_start,
  input logic                           i_stop,
  input logic                           i_halted,
  input logic [AXI_ADDR_W-1:PAGE_SHIFT] i_ring_base,
  input logic [RING_SIZE_W-1:0]         i_ring_size,
  input logic [RING_INDEX_W-1:0]        i_rd_index,
  input logic                           i_rec_valid,
  input rec_t                           i_rec,
  input logic                           i_awready,
  input logic                           i_wready,
  input logic                           i_bvalid,
  input logic [1:0]                     i_bresp,
  input logic                           i_pick
);

  localparam int unsigned QUEUE = AXI_OUTSTANDING;
  localparam int unsigned PTR_W = $clog2(QUEUE);
  localparam int unsigned QCNT_W = $clog2(QUEUE + 1);
  localparam int unsigned REC_N_W = $clog2(BURST_RECORDS + 1);
  localparam int unsigned BEAT_W = 5;
  localparam int unsigned TIME_W = 9;
  localparam int unsigned B_WAIT = 64;
  localparam logic [RING_INDEX_W-1:0] ONE = RING_INDEX_W'(1);

  logic                  rec_ready;
  wr_stat_t              stat;
  cnt_evt_t              cnt;
  logic                  awvalid;
  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0]  awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bready;

  // Unit under proof
  ty_lhr_wr u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (i_start),
    .i_stop         (i_stop),
    .i_halted       (i_halted),
    .i_ring_base    (i_ring_base),
    .i_ring_size    (i_ring_size),
    .i_rd_index     (i_rd_index),
    .i_rec_valid    (i_rec_valid),
    .o_rec_ready    (rec_ready),
    .i_rec          (i_rec),
    .o_stat         (stat),
    .o_cnt          (cnt),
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
    .i_m_axi_bresp  (i_bresp)
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  // Handshakes at the ports
  logic                  rec_fire;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic [REC_N_W-1:0]    aw_records;
  logic [RING_INDEX_W-1:0] size_mask;
  logic [RING_INDEX_W-1:0] ring_slots;

  assign rec_fire   = i_rec_valid && rec_ready;
  assign aw_fire    = awvalid && i_awready;
  assign w_fire     = wvalid && i_wready;
  assign b_fire     = i_bvalid && bready;
  assign aw_records = REC_N_W'((awlen + 1'b1) >> 1);
  assign ring_slots = ONE << i_ring_size;
  assign size_mask  = ring_slots - ONE;

  // Bursts taken on AW and not yet answered, oldest first, with the W beats sent for each
  logic [QUEUE-1:0][REC_N_W-1:0] queue_r;
  logic [PTR_W-1:0]              head_r;
  logic [QCNT_W-1:0]             open_r;
  logic [QCNT_W-1:0]             w_done_r;
  logic [PTR_W-1:0]              w_ptr;
  logic [BEAT_W-1:0]             w_beat_r;
  logic                          w_burst_end;

  assign w_ptr       = head_r + PTR_W'(w_done_r);
  assign w_burst_end = w_fire && {1'b0, w_beat_r} + 1'b1 == {queue_r[w_ptr], 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r   <= '0;
      open_r   <= '0;
      w_done_r <= '0;
      w_beat_r <= '0;
    end else begin
      if (aw_fire) queue_r[head_r+PTR_W'(open_r)] <= aw_records;
      if (b_fire) head_r <= head_r + 1'b1;
      open_r   <= open_r + QCNT_W'(aw_fire) - QCNT_W'(b_fire);
      w_done_r <= w_done_r + QCNT_W'(w_burst_end) - QCNT_W'(b_fire);
      if (w_burst_end) w_beat_r <= '0;
      else if (w_fire) w_beat_r <= w_beat_r + 1'b1;
    end
  end

  // Published index as the specification defines it: OKAY responses in order, frozen at the
  // first other one, seen two cycles after the handshake
  logic [RING_INDEX_W-1:0] pub_r;
  logic [RING_INDEX_W-1:0] pub_seen_r;
  logic                    frozen_r;
  logic                    frozen_seen_r;
  logic [RING_INDEX_W-1:0] issued_r;
  logic [QCNT_W-1:0]       lost_r;
  logic [RING_INDEX_W-1:0] lost_records_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      pub_r      <= '0;
      pub_seen_r <= '0;
      frozen_r      <= 1'b0;
      frozen_seen_r  <= 1'b0;
      issued_r       <= '0;
      lost_r         <= '0;
      lost_records_r <= '0;
    end else begin
      if (b_fire && !frozen_r) begin
        if (i_bresp == RESP_OKAY) pub_r <= pub_r + RING_INDEX_W'(queue_r[head_r]);
        else frozen_r <= 1'b1;
      end
      pub_seen_r    <= pub_r;
      frozen_seen_r <= frozen_r;
      if (aw_fire) issued_r <= issued_r + RING_INDEX_W'(aw_records);
      if (b_fire && (frozen_r || i_bresp != RESP_OKAY)) begin
        lost_r         <= lost_r + 1'b1;
        lost_records_r <= lost_records_r + RING_INDEX_W'(queue_r[head_r]);
      end
    end
  end

  // Callers: the registers give a legal ring, static while enabled, start only when the block
  // is idle and zero the read index with it, and software moves the read index forward up to
  // the published index. Records hold while they wait. The memory answers a burst only after
  // its last W beat.
  logic [RING_INDEX_W-1:0] rd_prev_r;

  always_ff @(posedge i_clk) rd_prev_r <= i_rd_index;

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
    assume (i_ring_size >= RING_SIZE_W'(RING_SIZE_MIN) && i_ring_size <= RING_SIZE_W'(RING_SIZE_MAX));
    if (!i_rst_n) assume (!i_bvalid && !i_start && !i_stop && i_rd_index == '0);
    if (i_start) assume (!stat.busy && !i_stop && i_rd_index == '0);
  end

  // Memory answers only bursts it has taken, and in the tasks that follow the W beats only
  // after their last beat
  always_comb begin
`ifdef W_BEATS
    if (i_bvalid) assume (w_done_r != '0);
`elsif PROGRESS
    if (i_bvalid) assume (w_done_r != '0);
`else
    if (i_bvalid) assume (open_r != '0);
`endif
  end

  always_ff @(posedge i_clk) begin
    if (past_valid && i_rst_n && $past(i_rst_n) && !i_start) begin
      assume (i_ring_size == $past(i_ring_size) && i_ring_base == $past(i_ring_base));
    end
    if (past_valid && i_rst_n && !i_start) begin
      assume (i_rd_index - rd_prev_r <= stat.wr_index - rd_prev_r);
    end
    if (past_valid && i_rst_n && $past(i_rst_n && i_rec_valid && !rec_ready && !i_stop)) begin
      assume (i_rec_valid && i_rec == $past(i_rec));
    end
  end

`ifdef PROGRESS
  // Count the records taken since reset
  logic [RING_INDEX_W-1:0] taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) taken_r <= '0;
    else if (rec_fire) taken_r <= taken_r + ONE;
  end

  // Memory takes AW and W at once and answers within 64 cycles of the last W beat, the reader
  // is still and the ring has room for every record taken, and nothing stops or halts
  logic [TIME_W-1:0] b_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || b_fire || w_done_r == '0) b_wait_r <= '0;
    else if (b_wait_r != '1) b_wait_r <= b_wait_r + 1'b1;
  end

  always_comb begin
    assume (i_awready && i_wready && !i_stop && !i_start && !i_halted);
    assume (i_bresp == RESP_OKAY);
    if (w_done_r != '0 && b_wait_r >= TIME_W'(B_WAIT)) assume (i_bvalid);
    assume (taken_r - i_rd_index <= ring_slots);
  end

  always_ff @(posedge i_clk) begin
    if (past_valid && i_rst_n && $past(i_rst_n)) assume (i_rd_index == $past(i_rd_index));
  end

  // Track one column record, picked freely, until the published index passes its slot
  logic                    track_r;
  logic [RING_INDEX_W-1:0] track_slot_r;
  logic [TIME_W-1:0]       track_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r     <= 1'b0;
      track_age_r <= '0;
    end else if (track_r) begin
      if (stat.wr_index - track_slot_r - ONE < taken_r - track_slot_r) begin
        track_r <= 1'b0;
      end else if (track_age_r != '1) begin
        track_age_r <= track_age_r + 1'b1;
      end
    end else if (rec_fire && i_rec.column && i_pick) begin
      track_r      <= 1'b1;
      track_slot_r <= taken_r;
      track_age_r  <= '0;
    end
  end

  p_publish_bound :
  assert property (@(posedge i_clk) !i_rst_n || !track_r || track_age_r < TIME_W'(BOUND));
`ifndef FORMAL
  s_publish_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_r |-> track_age_r < TIME_W'(BOUND));
`endif
`elsif W_BEATS
  logic [QUEUE-1:0] entry_ok;

  always_comb begin
    for (int i = 0; i < QUEUE; i++) begin
      entry_ok[i] = QCNT_W'(i) >= open_r || (queue_r[head_r+PTR_W'(i)] != '0 &&
                    queue_r[head_r+PTR_W'(i)] <= REC_N_W'(BURST_RECORDS));
    end
  end

  // W beats in the prover's form
  p_w_known :
  assert property (@(posedge i_clk) !i_rst_n || !wvalid || w_done_r < open_r);
  p_w_last :
  assert property (@(posedge i_clk) !i_rst_n || !wvalid ||
                   wlast == ({1'b0, w_beat_r} + 1'b1 == {queue_r[w_ptr], 1'b0}));
`ifndef FORMAL
  s_w_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wvalid |-> w_done_r < open_r);
  s_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wvalid |-> wlast == ({1'b0, w_beat_r} + 1'b1 == {queue_r[w_ptr], 1'b0}));
`endif

  // Helper invariants: the beats in the W slice and the writer's beat position follow the
  // port position, and its W queue holds the bursts not yet fully presented
  typedef struct packed {
    logic [QCNT_W-1:0] burst;
    logic [BEAT_W-1:0] beat;
  } pos_t;

  function automatic pos_t next_pos(pos_t pos);
    pos_t result;
    if ({1'b0, pos.beat} + 1'b1 == {queue_r[head_r+PTR_W'(pos.burst)], 1'b0}) begin
      result.burst = pos.burst + 1'b1;
      result.beat  = '0;
    end else begin
      result.burst = pos.burst;
      result.beat  = pos.beat + 1'b1;
    end
    return result;
  endfunction

  function automatic logic pos_last(pos_t pos);
    return {1'b0, pos.beat} + 1'b1 == {queue_r[head_r+PTR_W'(pos.burst)], 1'b0};
  endfunction

  function automatic logic pos_in(pos_t pos);
    return {1'b0, pos.beat} < {queue_r[head_r+PTR_W'(pos.burst)], 1'b0};
  endfunction

  pos_t             port_pos;
  pos_t             skid_pos;
  pos_t             in_pos;
  logic [QCNT_W-1:0] w_popped;
  logic [QUEUE-1:0] w_queue_ok;
  logic             out_valid;
  logic             skid_valid;

  assign out_valid  = u_dut.u_w_out.out_valid_r;
  assign skid_valid = u_dut.u_w_out.skid_valid_r;
  assign port_pos   = '{burst: w_done_r, beat: w_beat_r};
  assign skid_pos   = next_pos(port_pos);
  assign in_pos     = skid_valid ? next_pos(skid_pos) : out_valid ? skid_pos : port_pos;
  assign w_popped   = in_pos.burst;

  always_comb begin
    for (int i = 0; i < QUEUE; i++) begin
      w_queue_ok[i] = QCNT_W'(i) >= u_dut.u_w_queue.count_r ||
                      u_dut.u_w_queue.mem_r[u_dut.u_w_queue.rd_ptr_r+PTR_W'(i)] ==
                      queue_r[head_r+PTR_W'(w_popped)+PTR_W'(i)];
    end
  end

  h_w_queue :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (QCNT_W'(u_dut.outstanding_r) - QCNT_W'(u_dut.b_valid_r) == open_r &&
                    {1'b0, open_r} + (QCNT_W + 1)'(awvalid) <= (QCNT_W + 1)'(QUEUE) &&
                    (!u_dut.aw_valid_r || (u_dut.aw_burst_r.records != '0 &&
                                           u_dut.aw_burst_r.records <= REC_N_W'(BURST_RECORDS))) &&
                    entry_ok == '1 && w_popped <= open_r && w_done_r <= open_r &&
                    u_dut.u_w_queue.count_r == open_r - w_popped && w_queue_ok == '1 &&
                    u_dut.u_w_queue.wr_ptr_r == u_dut.u_w_queue.rd_ptr_r +
                                                PTR_W'(u_dut.u_w_queue.count_r)));
  h_w_pos :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((out_valid || !skid_valid) &&
                    (w_done_r < open_r || (w_beat_r == '0 && !out_valid)) &&
                    (w_done_r == open_r || pos_in(port_pos)) &&
                    (!skid_valid || skid_pos.burst < open_r) &&
                    (w_popped == open_r ||
                     {u_dut.w_record_r, u_dut.w_high_r} == BEAT_W'(in_pos.beat)) &&
                    (w_popped != open_r || (u_dut.w_record_r == '0 && !u_dut.w_high_r)) &&
                    (!out_valid || u_dut.u_w_out.out_data_r[AXI_DATA_W] == pos_last(port_pos)) &&
                    (!skid_valid || u_dut.u_w_out.skid_data_r[AXI_DATA_W] == pos_last(skid_pos))));
`else
  // Properties in the prover's form
  p_published :
  assert property (@(posedge i_clk) !i_rst_n || stat.wr_index == pub_seen_r);
  p_pub_issued :
  assert property (@(posedge i_clk) !i_rst_n ||
                   issued_r - stat.wr_index <= RING_INDEX_W'(QUEUE * BURST_RECORDS));
  p_pub_ring :
  assert property (@(posedge i_clk) !i_rst_n || i_start || stat.wr_index - i_rd_index <= ring_slots);
  p_room :
  assert property (@(posedge i_clk) !i_rst_n || !awvalid ||
                   issued_r + RING_INDEX_W'(aw_records) - i_rd_index <= ring_slots);
  p_aw_addr :
  assert property (@(posedge i_clk) !i_rst_n || !awvalid ||
                   awaddr == {i_ring_base, PAGE_SHIFT'(0)} +
                             AXI_ADDR_W'({issued_r & size_mask, 4'd0}));
  p_aw_4k :
  assert property (@(posedge i_clk) !i_rst_n || !awvalid ||
                   13'(awaddr[PAGE_SHIFT-1:0]) + 13'({awlen, 3'd0}) + 13'd8 <= 13'(4096));
  p_aw_form :
  assert property (@(posedge i_clk) !i_rst_n || !awvalid ||
                   (awlen[0] && awlen < AXI_LEN_W'(AXI_MAX_BEATS) && awid == '0 &&
                    awsize == 3'd3 && awburst == 2'b01));
  p_aw_limit :
  assert property (@(posedge i_clk) !i_rst_n || !awvalid || open_r < QCNT_W'(QUEUE));
  p_busy :
  assert property (@(posedge i_clk) !i_rst_n || open_r == '0 || stat.busy);


  // Helper invariants: the writer's counts, response queue, indices and freeze equal the
  // harness's, with the registered response one cycle behind the handshake
  logic [QCNT_W-1:0]       dut_open;
  logic [PTR_W-1:0]        dut_head;
  logic [RING_INDEX_W-1:0] pending_pub;
  logic [QUEUE-1:0]        queue_ok;
  logic [RING_INDEX_W-1:0] open_records;
  logic [QUEUE-1:0]        entry_ok;

  assign dut_open    = QCNT_W'(u_dut.outstanding_r) - QCNT_W'(u_dut.b_valid_r);
  assign dut_head    = head_r - PTR_W'(u_dut.b_valid_r);
  assign pending_pub = (u_dut.b_valid_r && u_dut.b_resp_r == RESP_OKAY && !u_dut.frozen_r) ?
                       RING_INDEX_W'(queue_r[dut_head]) : '0;

  always_comb begin
    open_records = '0;
    for (int i = 0; i < QUEUE; i++) begin
      if (QCNT_W'(i) < open_r) begin
        open_records = open_records + RING_INDEX_W'(queue_r[head_r+PTR_W'(i)]);
        entry_ok[i] = queue_r[head_r+PTR_W'(i)] != '0 &&
                      queue_r[head_r+PTR_W'(i)] <= REC_N_W'(BURST_RECORDS);
      end else begin
        entry_ok[i] = 1'b1;
      end
      queue_ok[i] = QCNT_W'(i) >= u_dut.u_b_queue.count_r ||
                    u_dut.u_b_queue.mem_r[u_dut.u_b_queue.rd_ptr_r+PTR_W'(i)][REC_N_W:1] ==
                    queue_r[dut_head+PTR_W'(i)];
    end
  end

  h_count :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (dut_open == open_r && open_r <= QCNT_W'(QUEUE) &&
                    u_dut.u_b_queue.count_r == QCNT_W'(u_dut.outstanding_r) &&
                    u_dut.u_b_queue.wr_ptr_r == u_dut.u_b_queue.rd_ptr_r +
                                                PTR_W'(u_dut.u_b_queue.count_r)));
  h_queue :
  assert property (@(posedge i_clk) !i_rst_n || queue_ok == '1);
  h_publish :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_dut.frozen_r == frozen_seen_r && pub_r == pub_seen_r + pending_pub &&
                    frozen_r == (frozen_seen_r ||
                                 (u_dut.b_valid_r && u_dut.b_resp_r != RESP_OKAY))));
  h_account :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (entry_ok == '1 && issued_r == pub_r + open_records + lost_records_r &&
                    lost_records_r <= RING_INDEX_W'(lost_r) * RING_INDEX_W'(BURST_RECORDS) &&
                    (frozen_r || lost_r == '0) &&
                    {1'b0, open_r} + {1'b0, lost_r} + (QCNT_W + 1)'(awvalid) <=
                    (QCNT_W + 1)'(QUEUE)));
  h_ring :
  assert property (@(posedge i_clk) !i_rst_n || i_start ||
                   (stat.wr_index - i_rd_index <= u_dut.issue_index_r - i_rd_index &&
                    u_dut.issue_index_r - i_rd_index <= ring_slots));
  h_room :
  assert property (@(posedge i_clk) !i_rst_n || i_start || u_dut.aw_valid_r ||
                   u_dut.rd_index_r != i_rd_index || u_dut.rd_seen_r != i_rd_index ||
                   {1'b0, u_dut.issue_index_r - i_rd_index} + 33'(u_dut.room_r) <=
                   {1'b0, ring_slots});
  h_issue :
  assert property (@(posedge i_clk) !i_rst_n ||
                   u_dut.issue_index_r == issued_r +
                   (u_dut.aw_valid_r ? RING_INDEX_W'(u_dut.aw_burst_r.records) : '0));
`ifndef FORMAL
  // The same properties as concurrent assertions
  s_published :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stat.wr_index == pub_seen_r);
  s_pub_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issued_r - stat.wr_index <= RING_INDEX_W'(QUEUE * BURST_RECORDS));
  s_pub_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_start |-> stat.wr_index - i_rd_index <= ring_slots);
  s_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid |-> issued_r + RING_INDEX_W'(aw_records) - i_rd_index <= ring_slots);
  s_aw_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid |-> awaddr == {i_ring_base, PAGE_SHIFT'(0)} + AXI_ADDR_W'({issued_r & size_mask, 4'd0}));
  s_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid |-> 13'(awaddr[PAGE_SHIFT-1:0]) + 13'({awlen, 3'd0}) + 13'd8 <= 13'(4096));
  s_aw_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid |-> awlen[0] && awlen < AXI_LEN_W'(AXI_MAX_BEATS) && awid == '0 && awsize == 3'd3 &&
                awburst == 2'b01);
  s_aw_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) awvalid |-> open_r < QCNT_W'(QUEUE));
  s_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r != '0 |-> stat.busy);
`endif
`endif

endmodule
