// Tychy-FPS record writer

module ty_fps_wr
  import ty_fps_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Control
    input logic                  i_stop,
    input logic [AXI_ADDR_W-1:0] i_vox_addr,
    input logic [AXI_ADDR_W-1:0] i_smp_addr,
    input logic                  i_start,

    // Voxel records from the finish pass
    input  logic i_vrec_valid,
    output logic o_vrec_ready,
    input  rec_t i_vrec,

    // Sample records from the lanes
    input  logic i_srec_valid,
    output logic o_srec_ready,
    input  rec_t i_srec,

    // Status
    output logic o_idle,
    output logic o_error,
    output logic o_beat,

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
    input  logic                i_m_axi_bvalid,
    output logic                o_m_axi_bready,
    input  logic [AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [         1:0] i_m_axi_bresp
);

  // Two bursts of records, so one fills while the other is sent
  localparam int unsigned BUF_RECORDS = 2 * AXI_MAX_BEATS;
  localparam int unsigned BUF_CNT_W = $clog2(BUF_RECORDS + 1);
  localparam int unsigned BURST_N_W = $clog2(AXI_MAX_BEATS + 1);
  localparam int unsigned OUT_CNT_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_BEAT_W = PAGE_SHIFT - BEAT_SHIFT;
  localparam int unsigned BURST_SHIFT = $clog2(AXI_MAX_BEATS);
  localparam int unsigned PTR_W = AXI_ADDR_W - BEAT_SHIFT;

  typedef struct packed {
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  // Record buffer
  logic                      in_valid;
  rec_t                      in_rec;
  rec_kind_e                 in_kind;
  logic                      dropping;
  logic                      accept;
  logic                      buf_push;
  logic                      buf_ready;
  logic                      buf_valid;
  logic                      buf_pop;
  logic                      buf_flush;
  logic      [    REC_W-1:0] buf_data;
  logic      [BUF_CNT_W-1:0] buf_count;
  logic      [BUF_CNT_W-1:0] waiting_r;
  logic      [BUF_CNT_W-1:0] unsent_r;
  logic                      last_waiting_r;
  rec_kind_e                 kind_r;
  logic                      drop_r;

  // Burst size and the AW register
  logic      [    PTR_W-1:0] vox_ptr_r;
  logic      [    PTR_W-1:0] smp_ptr_r;
  logic      [    PTR_W-1:0] ptr;
  logic      [BURST_N_W-1:0] to_page;
  logic      [BURST_N_W-1:0] burst_n;
  logic                      burst_full;
  logic                      error_in;
  logic                      issue_ready;
  logic                      issue;
  logic                      start_r;
  logic      [    PTR_W-1:0] vox_base_r;
  logic      [    PTR_W-1:0] smp_base_r;
  logic                      aw_valid_r;
  rec_kind_e                 aw_kind_r;
  logic                      advance_r;
  logic      [    PTR_W-1:0] aw_ptr_r;
  logic      [BURST_N_W-1:0] aw_beats_r;
  logic                      aw_fire;
  logic      [OUT_CNT_W-1:0] outstanding_r;

  // W beats
  logic                      w_queue_ready;
  logic                      w_queue_valid;
  logic      [BURST_N_W-1:0] w_queue_beats;
  logic      [BURST_N_W-1:0] w_count_r;
  logic                      beat_valid;
  logic                      beat_ready;
  logic                      beat_fire;
  beat_t                     beat;
  beat_t                     w_out;
  logic                      w_out_valid;
  logic                      w_fire;
  logic                      w_beat_r;

  // Responses
  logic                      b_valid_r;
  logic      [          1:0] b_resp_r;
  logic                      b_error;

  // Take one record stream at a time, since the two are never valid together
  assign in_valid = i_vrec_valid || i_srec_valid;
  assign in_rec = i_vrec_valid ? i_vrec : i_srec;
  assign in_kind = i_vrec_valid ? REC_VOXEL : REC_SAMPLE;

  // Hold the next record back while a closing one waits, so a burst never spans two arrays
  assign dropping = i_stop || drop_r;
  assign accept = buf_ready && !last_waiting_r;
  assign buf_push = in_valid && accept && !dropping;

  // The readies come from flops and a stop opens them a cycle later. A record offered in the
  // cycle of a stop is dropped whether or not it is taken, because its source clears it at the
  // same edge. A record taken in reset is lost with the buffer.
  assign o_vrec_ready = drop_r || accept;
  assign o_srec_ready = drop_r || accept;

  // Drop the records that no burst holds once the issued ones have left
  assign buf_flush = drop_r && (unsent_r == '0);

  ty_fifo #(
      .DATA_W(REC_W),
      .DEPTH (BUF_RECORDS)
  ) u_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(buf_flush),
      .i_valid(buf_push),
      .o_ready(buf_ready),
      .i_data (in_rec.data),
      .o_valid(buf_valid),
      .i_ready(buf_pop),
      .o_data (buf_data),
      .o_count(buf_count)
  );

  // Records left to the next 4 KiB boundary of the array, at most a burst
  assign ptr = (kind_r == REC_SAMPLE) ? smp_ptr_r : vox_ptr_r;

  always_comb begin
    if (ptr[PAGE_BEAT_W-1:BURST_SHIFT] == '1) begin
      to_page = BURST_N_W'(AXI_MAX_BEATS) - BURST_N_W'(ptr[BURST_SHIFT-1:0]);
    end else begin
      to_page = BURST_N_W'(AXI_MAX_BEATS);
    end
  end

  // Burst size: the waiting records, cut at the boundary
  assign burst_full = (waiting_r >= BUF_CNT_W'(to_page));
  assign burst_n = burst_full ? to_page : BURST_N_W'(waiting_r);

  // Issue a full burst, or what waits once the array is closed. A non-OKAY response in this
  // cycle stops the next request as well, but it reaches only the counts and valids: the AW
  // register may load a burst that is not issued, which is harmless while its valid is low.
  // START needs no term here, because it comes only while the writer is idle and nothing waits.
  assign error_in = i_m_axi_bvalid && (i_m_axi_bresp != AXI_RESP_OKAY);
  assign issue_ready = !aw_valid_r && !dropping && !b_error &&
                       (outstanding_r < OUT_CNT_W'(AXI_OUTSTANDING)) && (waiting_r != '0) &&
                       (burst_full || last_waiting_r);
  assign issue = issue_ready && !error_in;

  // Buffer occupancy and the closing record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r      <= '0;
      unsent_r       <= '0;
      last_waiting_r <= 1'b0;
      kind_r         <= REC_VOXEL;
      drop_r         <= 1'b0;
    end else begin
      unsent_r <= unsent_r + (issue ? BUF_CNT_W'(burst_n) : '0) - BUF_CNT_W'(buf_pop);

      if (dropping || b_error) begin
        waiting_r      <= '0;
        last_waiting_r <= 1'b0;
      end else begin
        waiting_r <= waiting_r + BUF_CNT_W'(buf_push) - (issue ? BUF_CNT_W'(burst_n) : '0);
        if (issue && (BUF_CNT_W'(burst_n) == waiting_r)) last_waiting_r <= 1'b0;
        if (buf_push && in_rec.last) last_waiting_r <= 1'b1;
      end

      if (buf_push) kind_r <= in_kind;

      if (i_stop || b_error) drop_r <= 1'b1;
      else if (buf_flush) drop_r <= 1'b0;
    end
  end

  // Array pointers and the AW register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vox_ptr_r     <= '0;
      smp_ptr_r     <= '0;
      start_r       <= 1'b0;
      advance_r     <= 1'b0;
      aw_valid_r    <= 1'b0;
      outstanding_r <= '0;
    end else begin
      // Load the arrays in the cycle after START from the addresses of the START cycle, which
      // keeps the register port's write decode off the pointer enables. No burst can be issued
      // before then. Advance the array in the cycle after the issue, which cannot issue again
      // because the AW register is still full.
      start_r <= i_start;
      if (start_r) begin
        vox_ptr_r <= vox_base_r;
        smp_ptr_r <= smp_base_r;
      end else if (advance_r && (aw_kind_r == REC_SAMPLE)) begin
        smp_ptr_r <= smp_ptr_r + PTR_W'(aw_beats_r);
      end else if (advance_r) begin
        vox_ptr_r <= vox_ptr_r + PTR_W'(aw_beats_r);
      end
      advance_r <= issue;

      if (issue) aw_valid_r <= 1'b1;
      else if (aw_fire) aw_valid_r <= 1'b0;

      outstanding_r <= outstanding_r + OUT_CNT_W'(issue) - OUT_CNT_W'(b_valid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    vox_base_r <= i_vox_addr[AXI_ADDR_W-1:BEAT_SHIFT];
    smp_base_r <= i_smp_addr[AXI_ADDR_W-1:BEAT_SHIFT];
  end

  always_ff @(posedge i_clk) begin
    if (issue_ready) begin
      aw_ptr_r   <= ptr;
      aw_beats_r <= burst_n;
      aw_kind_r  <= kind_r;
    end
  end

  assign aw_fire         = o_m_axi_awvalid && i_m_axi_awready;
  assign o_m_axi_awvalid = aw_valid_r && i_rst_n;
  assign o_m_axi_awid    = AXI_WR_ID;
  assign o_m_axi_awaddr  = {aw_ptr_r, BEAT_SHIFT'(0)};
  assign o_m_axi_awlen   = AXI_LEN_W'(aw_beats_r - 1'b1);
  assign o_m_axi_awsize  = AXI_SIZE_BEAT;
  assign o_m_axi_awburst = AXI_BURST_INCR;

  // Taken bursts pace the W beats
  ty_fifo #(
      .DATA_W(BURST_N_W),
      .DEPTH (AXI_OUTSTANDING)
  ) u_w_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(aw_fire),
      .o_ready(w_queue_ready),
      .i_data (aw_beats_r),
      .o_valid(w_queue_valid),
      .i_ready(beat_fire && beat.last),
      .o_data (w_queue_beats),
      // verilator lint_off PINCONNECTEMPTY
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // One record a beat, after its burst's AW
  assign beat_valid = w_queue_valid && buf_valid;
  assign beat.data  = buf_data;
  assign beat.last  = (w_count_r == w_queue_beats - 1'b1);
  assign beat_fire  = beat_valid && beat_ready;
  assign buf_pop    = beat_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_count_r <= '0;
    end else if (beat_fire) begin
      w_count_r <= beat.last ? '0 : w_count_r + 1'b1;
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
  assign w_fire = o_m_axi_wvalid && i_m_axi_wready;
  assign o_m_axi_wdata = w_out.data;
  assign o_m_axi_wlast = w_out.last;
  assign o_m_axi_wstrb = '1;

  // Responses come back in order on one ID
  assign o_m_axi_bready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_resp_r  <= AXI_RESP_OKAY;
    end else begin
      b_valid_r <= i_m_axi_bvalid;
      b_resp_r  <= i_m_axi_bresp;
    end
  end

  assign b_error = b_valid_r && (b_resp_r != AXI_RESP_OKAY);

  // Status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= 1'b0;
    end else begin
      w_beat_r <= w_fire;
    end
  end

  assign o_idle  = (buf_count == '0) && !aw_valid_r && (outstanding_r == '0) && !b_valid_r &&
                   !w_out_valid;
  assign o_error = b_error;
  assign o_beat = w_beat_r;

`ifndef SYNTHESIS
  // W beats sent of the burst at the head
  logic [AXI_LEN_W:0] w_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) w_beats_r <= '0;
    else if (w_fire) w_beats_r <= o_m_axi_wlast ? '0 : w_beats_r + 1'b1;
  end

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(
      o_m_axi_awaddr
  ) && $stable(
      o_m_axi_awlen
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid && $stable(
      o_m_axi_wdata
  ) && $stable(
      o_m_axi_wlast
  ));
  a_aw_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_awvalid |-> 32'(o_m_axi_awlen) < AXI_MAX_BEATS);
  a_aw_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_awvalid |-> 32'(o_m_axi_awaddr[PAGE_SHIFT-1:0]) +
                          32'(BEAT_BYTES) * (32'(o_m_axi_awlen) + 32'd1) <= 32'(1 << PAGE_SHIFT));
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= OUT_CNT_W'(AXI_OUTSTANDING));
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> w_queue_ready);
  a_burst_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> 32'(burst_n) <= 32'(buf_count));
  a_issued_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_queue_valid |-> buf_valid);
  a_wlast_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_fire |-> 32'(w_beats_r) < AXI_MAX_BEATS);
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> outstanding_r != '0);
  a_buffer_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !drop_r |-> 32'(waiting_r) + 32'(unsent_r) == 32'(buf_count));
  a_one_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_vrec_valid && i_srec_valid));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
  a_start_no_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !issue);
  a_load_before_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_r |-> !issue && !advance_r);
  a_no_issue_while_advancing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance_r |-> !issue);
  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      buf_push && (waiting_r != '0) && !issue |-> in_kind == kind_r);
  a_bready_out_of_reset :
  assert property (@(posedge i_clk) i_rst_n |-> o_m_axi_bready);
  a_ready_in_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_r |-> o_vrec_ready && o_srec_ready && !buf_push);
  a_reset_leaves_nothing :
  assert property (@(posedge i_clk) !i_rst_n |=> o_idle && waiting_r == '0 && !last_waiting_r);
  a_beat_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |=> o_beat);
`endif

endmodule
