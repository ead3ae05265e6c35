// Tychy-FPS input reader

module ty_fps_rd
  import ty_fps_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Control
    input  logic                  i_start,
    input  logic                  i_stop,
    input  logic [AXI_ADDR_W-1:0] i_addr,
    input  logic [   INDEX_W-1:0] i_count,
    input  logic                  i_stride16,
    output logic                  o_idle,
    output logic                  o_error,
    output logic                  o_beat,

    // AR channel
    output logic                  o_m_axi_arvalid,
    input  logic                  i_m_axi_arready,
    output logic [  AXI_ID_W-1:0] o_m_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic [           2:0] o_m_axi_arsize,
    output logic [           1:0] o_m_axi_arburst,

    // R channel
    input  logic                  i_m_axi_rvalid,
    output logic                  o_m_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [           1:0] i_m_axi_rresp,
    input  logic                  i_m_axi_rlast,

    // Input points
    output logic  o_pair_valid,
    input  logic  i_pair_ready,
    output pair_t o_pair
);

  // Landing buffer of eight full bursts, enough to cover 64 cycles of memory latency at one
  // beat a cycle
  localparam int unsigned LAND_BEATS = AXI_OUTSTANDING * AXI_MAX_BEATS;
  localparam int unsigned LAND_CNT_W = $clog2(LAND_BEATS + 1);
  localparam int unsigned BEAT_W = INDEX_W;
  localparam int unsigned BURST_N_W = $clog2(AXI_MAX_BEATS + 1);
  localparam int unsigned OUT_CNT_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_BEAT_W = PAGE_SHIFT - BEAT_SHIFT;
  localparam int unsigned BURST_SHIFT = $clog2(AXI_MAX_BEATS);
  localparam int unsigned PTR_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int unsigned SECOND_LSB = 64;

  // Two points of a beat at 8-byte stride, or one at 16
  typedef struct packed {
    point_t second;
    point_t first;
  } land_t;

  // Burst requests
  logic  [     PTR_W-1:0] next_ptr_r;
  logic  [    BEAT_W-1:0] remaining_r;
  logic  [LAND_CNT_W-1:0] credit_r;
  logic  [LAND_CNT_W-1:0] credit_kept;
  logic  [LAND_CNT_W-1:0] credit_issued;
  logic  [ OUT_CNT_W-1:0] outstanding_r;
  logic  [ BURST_N_W-1:0] to_page;
  logic  [ BURST_N_W-1:0] burst_n;
  logic                   issue_ready;
  logic                   issue;
  logic                   drop_r;
  logic                   error_in;
  logic                   ar_valid_r;
  logic  [     PTR_W-1:0] ar_ptr_r;
  logic  [ BURST_N_W-1:0] ar_beats_r;
  logic                   ar_fire;

  // R beats
  logic                   r_fire;
  logic                   r_valid_r;
  logic  [           1:0] r_resp_r;
  land_t                  r_data_r;
  logic                   r_error;
  logic                   land_push;
  logic                   beat_r;

  // Landing buffer and delivery
  logic                   land_ready;
  logic                   land_valid;
  logic                   land_pop;
  land_t                  land_head;
  logic  [LAND_CNT_W-1:0] land_count;
  logic                   land_flush;
  pair_t                  pair_next;
  logic                   pair_room;
  logic                   pair_take;
  logic  [    BEAT_W-1:0] out_beat_r;
  logic  [    BEAT_W-1:0] last_beat_r;
  logic                   stride16_r;
  logic                   odd_r;
  logic                   out_last;

  // Beats left to the next 4 KiB boundary, at most a burst
  always_comb begin
    if (next_ptr_r[PAGE_BEAT_W-1:BURST_SHIFT] == '1) begin
      to_page = BURST_N_W'(AXI_MAX_BEATS) - BURST_N_W'(next_ptr_r[BURST_SHIFT-1:0]);
    end else begin
      to_page = BURST_N_W'(AXI_MAX_BEATS);
    end
  end

  // Burst size: the beats left, cut at the boundary
  always_comb begin
    burst_n = to_page;
    if (remaining_r < BEAT_W'(burst_n)) burst_n = BURST_N_W'(remaining_r);
  end

  // Issue only when the burst's data has room to land. A non-OKAY beat in this cycle stops
  // the next request as well.
  assign error_in = i_m_axi_rvalid && (i_m_axi_rresp != AXI_RESP_OKAY);
  assign issue_ready = !ar_valid_r && !drop_r && !i_stop && !i_start && (remaining_r != '0) &&
                       (outstanding_r < OUT_CNT_W'(AXI_OUTSTANDING)) &&
                       (credit_r >= LAND_CNT_W'(burst_n));
  assign issue = issue_ready && !error_in;

  // The beat's response reaches only the AR valid, the burst count and remaining_r, to keep the
  // R port off the wide enables. Pointers and credits may then move for a burst that is not
  // issued, which is harmless, because the beat clears remaining_r and START reloads them. A
  // credit comes back when the consumer takes the pair, not when the beat leaves the buffer.
  assign credit_kept = credit_r + LAND_CNT_W'(pair_take);
  assign credit_issued = credit_kept - LAND_CNT_W'(burst_n);

  assign ar_fire = o_m_axi_arvalid && i_m_axi_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_ptr_r    <= '0;
      remaining_r   <= '0;
      credit_r      <= LAND_CNT_W'(LAND_BEATS);
      outstanding_r <= '0;
      ar_valid_r    <= 1'b0;
    end else begin
      if (i_start) begin
        next_ptr_r <= i_addr[AXI_ADDR_W-1:BEAT_SHIFT];
      end else if (issue_ready) begin
        next_ptr_r <= next_ptr_r + PTR_W'(burst_n);
      end

      if (i_start) begin
        remaining_r <= i_stride16 ? i_count : BEAT_W'(({1'b0, i_count} + 1'b1) >> 1);
      end else if (drop_r || i_stop || error_in) begin
        remaining_r <= '0;
      end else if (issue_ready) begin
        remaining_r <= remaining_r - BEAT_W'(burst_n);
      end

      if (i_start) begin
        credit_r <= LAND_CNT_W'(LAND_BEATS);
      end else begin
        credit_r <= issue_ready ? credit_issued : credit_kept;
      end

      outstanding_r <= outstanding_r + OUT_CNT_W'(issue) - OUT_CNT_W'(r_fire && i_m_axi_rlast);

      if (issue) ar_valid_r <= 1'b1;
      else if (ar_fire) ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_ready) begin
      ar_ptr_r   <= next_ptr_r;
      ar_beats_r <= burst_n;
    end
  end

  assign o_m_axi_arvalid = ar_valid_r && i_rst_n;
  assign o_m_axi_arid    = AXI_RD_ID;
  assign o_m_axi_araddr  = {ar_ptr_r, BEAT_SHIFT'(0)};
  assign o_m_axi_arlen   = AXI_LEN_W'(ar_beats_r - 1'b1);
  assign o_m_axi_arsize  = AXI_SIZE_BEAT;
  assign o_m_axi_arburst = AXI_BURST_INCR;

  // Take every R beat and register it
  assign o_m_axi_rready = i_rst_n;
  assign r_fire = i_m_axi_rvalid && o_m_axi_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= r_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire) begin
      r_resp_r        <= i_m_axi_rresp;
      r_data_r.first  <= i_m_axi_rdata[$bits(point_t)-1:0];
      r_data_r.second <= i_m_axi_rdata[SECOND_LSB+:$bits(point_t)];
    end
  end

  // Drop everything after a stop or a bus error, until the next start
  assign r_error = r_valid_r && (r_resp_r != AXI_RESP_OKAY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= 1'b0;
    end else if (i_start) begin
      drop_r <= 1'b0;
    end else if (i_stop || r_error) begin
      drop_r <= 1'b1;
    end
  end

  // Land the beats, for which the credits always leave room
  assign land_push  = r_valid_r && !r_error && !drop_r && !i_stop;
  assign land_flush = drop_r || i_stop || i_start;

  ty_fifo_2p #(
      .DATA_W($bits(land_t)),
      .DEPTH (LAND_BEATS)
  ) u_land (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(land_flush),
      .i_valid(land_push),
      .o_ready(land_ready),
      .i_data (r_data_r),
      .o_valid(land_valid),
      .i_ready(land_pop),
      .o_data (land_head),
      .o_count(land_count)
  );

  // Count the beats moved into the pair slice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_beat_r  <= '0;
      last_beat_r <= '0;
      stride16_r  <= 1'b0;
      odd_r       <= 1'b0;
    end else if (i_start) begin
      out_beat_r  <= '0;
      last_beat_r <= i_stride16 ? i_count - 1'b1 : BEAT_W'((i_count - 1'b1) >> 1);
      stride16_r  <= i_stride16;
      odd_r       <= i_count[0];
    end else if (land_pop) begin
      out_beat_r <= out_beat_r + 1'b1;
    end
  end

  assign out_last = (out_beat_r == last_beat_r);

  // Form the pair of the buffer's head
  always_comb begin
    pair_next.point[0] = land_head.first;
    pair_next.point[1] = land_head.second;
    pair_next.valid[0] = 1'b1;
    pair_next.valid[1] = !stride16_r && !(out_last && odd_r);
    pair_next.index    = stride16_r ? out_beat_r : {out_beat_r[BEAT_W-2:0], 1'b0};
    pair_next.last     = out_last;
  end

  // Hand the pair out through a slice, so the valid is a flop and not the buffer's valid, which
  // the buffer gates with the reset, and the consumer's ready stays off the buffer. The pair
  // stays valid through the first cycle of a stop or drop, when the consumer takes it with ready
  // high, and the flush empties the slice at its end.
  assign land_pop  = land_valid && pair_room;
  assign pair_take = o_pair_valid && i_pair_ready;

  ty_skid #(
      .DATA_W($bits(pair_t))
  ) u_pair (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(land_flush),
      .i_valid(land_valid),
      .o_ready(pair_room),
      .i_data (pair_next),
      .o_valid(o_pair_valid),
      .i_ready(i_pair_ready),
      .o_data (o_pair)
  );

  // Status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= 1'b0;
    end else begin
      beat_r <= r_fire;
    end
  end

  assign o_idle  = !ar_valid_r && (outstanding_r == '0) && !r_valid_r && (land_count == '0) &&
                   !o_pair_valid && pair_room && ((remaining_r == '0) || drop_r);
  assign o_error = r_error;
  assign o_beat = beat_r;

`ifndef SYNTHESIS
  // Beats of the burst at the head of the outstanding ones
  logic [AXI_LEN_W:0] r_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r_beats_r <= '0;
    else if (r_fire) r_beats_r <= i_m_axi_rlast ? '0 : r_beats_r + 1'b1;
  end

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_arvalid && !i_m_axi_arready |=> o_m_axi_arvalid && $stable(
      o_m_axi_araddr
  ) && $stable(
      o_m_axi_arlen
  ));
  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_arvalid |-> 32'(o_m_axi_arlen) < AXI_MAX_BEATS);
  a_ar_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_arvalid |-> 32'(o_m_axi_araddr[PAGE_SHIFT-1:0]) +
                          32'(BEAT_BYTES) * (32'(o_m_axi_arlen) + 32'd1) <= 32'(1 << PAGE_SHIFT));
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= OUT_CNT_W'(AXI_OUTSTANDING));
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> outstanding_r != '0);
  a_land_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land_push |-> land_ready);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !drop_r |-> 32'(credit_r) + 32'(land_count) + 32'(o_pair_valid) + 32'(!pair_room) <=
                  LAND_BEATS);
  a_rlast_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_fire |-> 32'(r_beats_r) < AXI_MAX_BEATS);
  a_pair_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pair_valid && !i_pair_ready && !i_stop |=> o_pair_valid && $stable(
      o_pair
  ));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
  a_rready_out_of_reset :
  assert property (@(posedge i_clk) i_rst_n |-> o_m_axi_rready);
  a_pair_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land_flush |=> !o_pair_valid);
  a_beat_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |=> o_beat);
`endif

endmodule
