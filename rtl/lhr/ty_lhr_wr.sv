// Tychy-LHR ring writer

module ty_lhr_wr
  import ty_lhr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Control and ring
    input logic                           i_start,
    input logic                           i_stop,
    input logic                           i_halted,
    input logic [AXI_ADDR_W-1:PAGE_SHIFT] i_ring_base,
    input logic [        RING_SIZE_W-1:0] i_ring_size,
    input logic [       RING_INDEX_W-1:0] i_rd_index,

    // Records from ranging
    input  logic i_rec_valid,
    output logic o_rec_ready,
    input  rec_t i_rec,

    // Status to the registers
    output wr_stat_t o_stat,
    output cnt_evt_t o_cnt,

    // AW channel
    output logic                  o_m_axi_awvalid,
    input  logic                  i_m_axi_awready,
    output logic [  AXI_ID_W-1:0] o_m_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic [           2:0] o_m_axi_awsize,
    output logic [           1:0] o_m_axi_awburst,

    // W channel
    output logic                  o_m_axi_wvalid,
    input  logic                  i_m_axi_wready,
    output logic [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                  o_m_axi_wlast,

    // B channel
    input  logic       i_m_axi_bvalid,
    output logic       o_m_axi_bready,
    input  logic [1:0] i_m_axi_bresp
);

  localparam int unsigned BUF_RECORDS = 2 * BURST_RECORDS;
  localparam int unsigned BUF_SLOT_W = $clog2(BUF_RECORDS);
  localparam int unsigned BUF_CNT_W = $clog2(BUF_RECORDS + 1);
  localparam int unsigned BURST_N_W = $clog2(BURST_RECORDS + 1);
  localparam int unsigned BURST_IDX_W = $clog2(BURST_RECORDS);
  localparam int unsigned OUT_CNT_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned PAGE_BYTES = 1 << PAGE_SHIFT;
  localparam int unsigned PAGE_SLOTS = PAGE_BYTES / RECORD_BYTES;
  localparam int unsigned PAGE_SLOT_W = $clog2(PAGE_SLOTS);
  localparam int unsigned SLOT_BYTE_W = $clog2(RECORD_BYTES);
  localparam int unsigned RING_SLOT_W = RING_SIZE_MAX;
  localparam int unsigned BASE_W = AXI_ADDR_W - PAGE_SHIFT;
  localparam logic [2:0] SIZE_8B = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic [BURST_N_W-1:0] records;
    logic                 column;
  } burst_t;

  typedef struct packed {
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  // Record buffer
  logic                       buf_push;
  logic                       buf_ready;
  logic                       buf_valid;
  logic                       buf_pop;
  logic                       buf_flush;
  logic   [     RECORD_W-1:0] buf_data;
  logic   [    BUF_CNT_W-1:0] buf_count;
  logic   [  BUF_RECORDS-1:0] col_flag_r;
  logic   [BURST_RECORDS-1:0] col_from_issue;
  logic   [   BUF_SLOT_W-1:0] wr_slot_r;
  logic   [   BUF_SLOT_W-1:0] issue_slot_r;
  logic   [    BUF_CNT_W-1:0] waiting_r;
  logic   [    BUF_CNT_W-1:0] unsent_r;
  logic                       drop_r;

  // Ring room and burst size
  logic   [ RING_INDEX_W-1:0] issue_index_r;
  logic   [ RING_INDEX_W-1:0] pub_index_r;
  logic   [ RING_INDEX_W-1:0] size_mask;
  logic   [ RING_INDEX_W-1:0] used;
  logic   [ RING_INDEX_W-1:0] free;
  logic                       ring_full;
  logic   [    BURST_N_W-1:0] room_r;
  logic   [ RING_INDEX_W-1:0] rd_index_r;
  logic   [ RING_INDEX_W-1:0] rd_seen_r;
  logic   [    BURST_N_W-1:0] room_nxt;
  logic   [    BURST_N_W-1:0] to_page;
  logic   [    BURST_N_W-1:0] waiting_clamp;
  logic   [    BURST_N_W-1:0] burst_n;
  logic   [BURST_RECORDS-1:0] burst_mask;
  logic                       burst_column;
  logic                       issue;
  logic   [  RING_SLOT_W-1:0] ring_slot;
  logic   [       BASE_W-1:0] burst_page;

  // AW register and the queues of taken bursts
  logic                       aw_valid_r;
  logic   [   AXI_ADDR_W-1:0] aw_addr_r;
  burst_t                     aw_burst_r;
  logic                       aw_fire;
  logic   [    OUT_CNT_W-1:0] outstanding_r;
  logic                       w_queue_ready;
  logic                       w_queue_valid;
  logic   [    BURST_N_W-1:0] w_queue_records;
  logic                       b_queue_ready;
  logic                       b_queue_valid;
  burst_t                     b_queue_head;

  // W beats
  logic   [  BURST_IDX_W-1:0] w_record_r;
  logic                       w_high_r;
  logic                       beat_valid;
  logic                       beat_ready;
  logic                       beat_fire;
  beat_t                      beat;
  beat_t                      w_out;
  logic                       w_out_valid;
  logic                       w_last_record;

  // Responses
  logic                       b_valid_r;
  logic   [              1:0] b_resp_r;
  logic                       frozen_r;
  logic                       col_done_r;
  logic                       error_r;
  logic   [              1:0] error_resp_r;
  logic                       ring_wait_r;

  // Buffer the records; the column flags sit beside the data by slot. The ready may be high in
  // reset, where the reset of the buffer and its counts wins over the push.
  assign buf_push = i_rec_valid && o_rec_ready;
  assign o_rec_ready = buf_ready && !drop_r;

  // Drop the records that no burst holds once the issued ones have left
  assign buf_flush = drop_r && (unsent_r == '0);

  ty_fifo #(
      .DATA_W(RECORD_W),
      .DEPTH (BUF_RECORDS)
  ) u_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(buf_flush),
      .i_valid(buf_push),
      .o_ready(buf_ready),
      .i_data (i_rec.data),
      .o_valid(buf_valid),
      .i_ready(buf_pop),
      .o_data (buf_data),
      .o_count(buf_count)
  );

  // Room in the ring, from the issued index and the software read index
  always_comb begin
    for (int bit_idx = 0; bit_idx < RING_INDEX_W; bit_idx++) begin
      size_mask[bit_idx] = (bit_idx < int'(i_ring_size));
    end
  end

  assign used = issue_index_r - rd_index_r;
  assign ring_full = |(used & ~size_mask);
  assign free = ~used & size_mask;

  always_comb begin
    if (ring_full) room_nxt = '0;
    else if (free >= RING_INDEX_W'(BURST_RECORDS - 1)) room_nxt = BURST_N_W'(BURST_RECORDS);
    else room_nxt = BURST_N_W'(free) + 1'b1;
  end

  // Slots left before the next 4 KiB boundary, at most a burst
  always_comb begin
    if (issue_index_r[PAGE_SLOT_W-1:BURST_IDX_W] == '1) begin
      to_page = BURST_N_W'(PAGE_SLOTS) - BURST_N_W'(issue_index_r[PAGE_SLOT_W-1:0]);
    end else begin
      to_page = BURST_N_W'(BURST_RECORDS);
    end
  end

  // Burst size: the oldest waiting records up to the room and the boundary
  assign waiting_clamp = (waiting_r >= BUF_CNT_W'(BURST_RECORDS)) ? BURST_N_W'(BURST_RECORDS) :
                         BURST_N_W'(waiting_r);

  always_comb begin
    burst_n = waiting_clamp;
    if (room_r < burst_n) burst_n = room_r;
    if (to_page < burst_n) burst_n = to_page;
  end

  always_comb begin
    for (int record = 0; record < BURST_RECORDS; record++) begin
      burst_mask[record] = (record < int'(burst_n));
    end
  end

  always_comb begin
    for (int record = 0; record < BURST_RECORDS; record++) begin
      col_from_issue[record] = col_flag_r[issue_slot_r+BUF_SLOT_W'(record)];
    end
  end

  assign burst_column = |(col_from_issue & burst_mask);

  // Issue when a burst's worth or a column record waits. The read index and the room
  // are registered, so a burst waits until the read index has been still for two
  // cycles, and its size then follows RING_RD as it stands.
  assign issue = !aw_valid_r && !drop_r && !frozen_r && !i_halted && !i_start && !i_stop &&
                 (i_rd_index == rd_index_r) && (rd_index_r == rd_seen_r) &&
                 (outstanding_r < OUT_CNT_W'(AXI_OUTSTANDING)) && (burst_n != '0) &&
                 ((waiting_r >= BUF_CNT_W'(BURST_RECORDS)) || (|col_flag_r));

  // Address of the first slot of the burst
  assign ring_slot = RING_SLOT_W'(issue_index_r & size_mask);
  assign burst_page = i_ring_base + BASE_W'(ring_slot[RING_SLOT_W-1:PAGE_SLOT_W]);

  // Buffer occupancy and the column flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r    <= '0;
      unsent_r     <= '0;
      drop_r       <= 1'b0;
      wr_slot_r    <= '0;
      issue_slot_r <= '0;
      col_flag_r   <= '0;
    end else begin
      unsent_r <= unsent_r + (issue ? BUF_CNT_W'(burst_n) : '0) - BUF_CNT_W'(beat_fire && w_high_r);

      if (i_stop) begin
        waiting_r  <= '0;
        col_flag_r <= '0;
        drop_r     <= 1'b1;
      end else begin
        waiting_r <= waiting_r + BUF_CNT_W'(buf_push) - (issue ? BUF_CNT_W'(burst_n) : '0);
        for (int slot = 0; slot < BUF_RECORDS; slot++) begin
          if (issue && (BUF_SLOT_W'(slot - int'(issue_slot_r)) < BUF_SLOT_W'(burst_n))) begin
            col_flag_r[slot] <= 1'b0;
          end
        end
        if (buf_push) col_flag_r[wr_slot_r] <= i_rec.column;
      end

      if (buf_flush) begin
        drop_r       <= 1'b0;
        wr_slot_r    <= '0;
        issue_slot_r <= '0;
      end else begin
        if (buf_push) wr_slot_r <= wr_slot_r + 1'b1;
        if (issue) issue_slot_r <= issue_slot_r + BUF_SLOT_W'(burst_n);
      end
    end
  end

  // Ring indices, room and the AW register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_index_r <= '0;
      room_r        <= '0;
      rd_index_r    <= '0;
      rd_seen_r     <= '0;
      aw_valid_r    <= 1'b0;
      outstanding_r <= '0;
      ring_wait_r   <= 1'b0;
    end else begin
      room_r      <= (i_start || i_stop) ? '0 : room_nxt;
      rd_index_r  <= i_rd_index;
      rd_seen_r   <= rd_index_r;
      ring_wait_r <= (waiting_r != '0) && ring_full;

      if (i_start) issue_index_r <= '0;
      else if (issue) issue_index_r <= issue_index_r + RING_INDEX_W'(burst_n);

      if (issue) aw_valid_r <= 1'b1;
      else if (aw_fire) aw_valid_r <= 1'b0;

      outstanding_r <= outstanding_r + OUT_CNT_W'(aw_fire) - OUT_CNT_W'(b_valid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      aw_addr_r          <= {burst_page, ring_slot[PAGE_SLOT_W-1:0], SLOT_BYTE_W'(0)};
      aw_burst_r.records <= burst_n;
      aw_burst_r.column  <= burst_column;
    end
  end

  assign aw_fire         = o_m_axi_awvalid && i_m_axi_awready;
  assign o_m_axi_awvalid = aw_valid_r && i_rst_n;
  assign o_m_axi_awid    = '0;
  assign o_m_axi_awaddr  = aw_addr_r;
  assign o_m_axi_awlen   = AXI_LEN_W'({aw_burst_r.records, 1'b0} - 1'b1);
  assign o_m_axi_awsize  = SIZE_8B;
  assign o_m_axi_awburst = BURST_INCR;

  // Taken bursts: one queue paces the W beats, the other the responses
  ty_fifo #(
      .DATA_W(BURST_N_W),
      .DEPTH (AXI_OUTSTANDING)
  ) u_w_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(aw_fire),
      .o_ready(w_queue_ready),
      .i_data (aw_burst_r.records),
      .o_valid(w_queue_valid),
      .i_ready(beat_fire && beat.last),
      .o_data (w_queue_records),
      // verilator lint_off PINCONNECTEMPTY
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  ty_fifo #(
      .DATA_W($bits(burst_t)),
      .DEPTH (AXI_OUTSTANDING)
  ) u_b_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(aw_fire),
      .o_ready(b_queue_ready),
      .i_data (aw_burst_r),
      .o_valid(b_queue_valid),
      .i_ready(b_valid_r),
      .o_data (b_queue_head),
      // verilator lint_off PINCONNECTEMPTY
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Two beats a record, low word first
  assign w_last_record = (BURST_N_W'(w_record_r) == w_queue_records - 1'b1);
  assign beat_valid = w_queue_valid && buf_valid;
  assign beat.data = w_high_r ? buf_data[RECORD_W-1:AXI_DATA_W] : buf_data[AXI_DATA_W-1:0];
  assign beat.last = w_high_r && w_last_record;
  assign beat_fire = beat_valid && beat_ready;
  assign buf_pop = beat_fire && w_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_record_r <= '0;
      w_high_r   <= 1'b0;
    end else if (beat_fire) begin
      w_high_r <= !w_high_r;
      if (beat.last) w_record_r <= '0;
      else if (w_high_r) w_record_r <= w_record_r + 1'b1;
    end
  end

  ty_skid #(
      .DATA_W($bits(beat_t))
  ) u_w_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(beat_valid),
      .o_ready(beat_ready),
      .i_data (beat),
      .o_valid(w_out_valid),
      .i_ready(i_m_axi_wready),
      .o_data (w_out)
  );

  assign o_m_axi_wvalid = w_out_valid && i_rst_n;
  assign o_m_axi_wdata  = w_out.data;
  assign o_m_axi_wlast  = w_out.last;
  assign o_m_axi_wstrb  = '1;

  // Publish in order over OKAY responses; freeze at the first other one
  assign o_m_axi_bready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r    <= 1'b0;
      b_resp_r     <= RESP_OKAY;
      pub_index_r  <= '0;
      frozen_r     <= 1'b0;
      col_done_r   <= 1'b0;
      error_r      <= 1'b0;
      error_resp_r <= RESP_OKAY;
    end else begin
      b_valid_r  <= i_m_axi_bvalid;
      b_resp_r   <= i_m_axi_bresp;
      col_done_r <= 1'b0;
      error_r    <= 1'b0;
      if (i_start) begin
        pub_index_r  <= '0;
        frozen_r     <= 1'b0;
        error_resp_r <= RESP_OKAY;
      end else if (b_valid_r && !frozen_r) begin
        if (b_resp_r == RESP_OKAY) begin
          pub_index_r <= pub_index_r + RING_INDEX_W'(b_queue_head.records);
          col_done_r  <= b_queue_head.column;
        end else begin
          frozen_r     <= 1'b1;
          error_r      <= 1'b1;
          error_resp_r <= b_resp_r;
        end
      end
    end
  end

  // Status and the ring-wait count
  always_comb begin
    o_stat.wr_index = pub_index_r;
    o_stat.col_done = col_done_r;
    o_stat.error = error_r;
    o_stat.error_resp = error_resp_r;
    o_stat.busy       = (buf_count != '0) || aw_valid_r || (outstanding_r != '0) || drop_r ||
                        b_valid_r || col_done_r || error_r;
  end

  always_comb begin
    o_cnt           = '0;
    o_cnt.ring_wait = ring_wait_r;
  end

`ifndef SYNTHESIS
  // Count the W beats of the burst at the head
  logic [AXI_LEN_W:0] burst_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) burst_beats_r <= '0;
    else if (beat_fire) burst_beats_r <= beat.last ? '0 : burst_beats_r + 1'b1;
  end

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(
      o_m_axi_awaddr
  ) && $stable(
      o_m_axi_awlen
  ));
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r <= OUT_CNT_W'(AXI_OUTSTANDING));
  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_fire |-> 32'(o_m_axi_awaddr[PAGE_SHIFT-1:0]) + 32'({o_m_axi_awlen, 3'd0}) + 32'd8 <=
      32'(PAGE_BYTES));
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_fire |-> w_queue_ready && b_queue_ready);
  a_burst_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_fire && beat.last |-> 32'(burst_beats_r) + 32'd1 == 32'({w_queue_records, 1'b0}));
  a_issued_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_queue_valid |-> buf_valid);
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> b_queue_valid);
  a_buffer_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !drop_r |-> 32'(waiting_r) + 32'(unsent_r) == 32'(buf_count));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_stat.busy);
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> {1'b0, used} + 33'(burst_n) <= 33'(size_mask) + 33'd1);
`endif

endmodule
