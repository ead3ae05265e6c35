// Tychy-FPS input reader properties

// verilator coverage_off
module fv_fps_rd_props
  import ty_fps_pkg::*;
#(
  parameter int unsigned CNT_W = 21
) (
  input logic i_clk,
  input logic i_rst_n,

  // Port of the reader, named as in ty_fps_rd
  input logic                  i_start,
  input logic                  i_stop,
  input logic [AXI_ADDR_W-1:0] i_addr,
  input logic [   INDEX_W-1:0] i_count,
  input logic                  i_stride16,
  input logic                  o_idle,
  input logic                  o_m_axi_arvalid,
  input logic                  i_m_axi_arready,
  input logic [  AXI_ID_W-1:0] o_m_axi_arid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_araddr,
  input logic [ AXI_LEN_W-1:0] o_m_axi_arlen,
  input logic [           2:0] o_m_axi_arsize,
  input logic [           1:0] o_m_axi_arburst,
  input logic                  i_m_axi_rvalid,
  input logic                  o_m_axi_rready,
  input logic [AXI_DATA_W-1:0] i_m_axi_rdata,
  input logic [           1:0] i_m_axi_rresp,
  input logic                  i_m_axi_rlast,
  input logic                  o_pair_valid,
  input logic                  i_pair_ready,
  input pair_t                 o_pair,

  // Beat to track, chosen freely as it arrives
  input logic i_pick
);

  localparam int unsigned QUEUE = AXI_OUTSTANDING;
  localparam int unsigned PTR_W = $clog2(QUEUE);
  localparam int unsigned OPEN_W = $clog2(QUEUE + 1);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned LAND_BEATS = AXI_OUTSTANDING * AXI_MAX_BEATS;
  localparam int unsigned SECOND_LSB = 64;
  localparam int unsigned POINT_W = $bits(point_t);

  // Job as latched at the start: next address, points, stride and the beats it covers
  logic [AXI_ADDR_W-1:0] next_r;
  logic [   INDEX_W-1:0] count_r;
  logic                  stride16_r;
  logic [     CNT_W-1:0] total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      stride16_r <= 1'b0;
    end else if (i_start) begin
      count_r    <= i_count;
      stride16_r <= i_stride16;
    end
  end

  assign total = stride16_r ? CNT_W'(count_r) : CNT_W'((CNT_W'(count_r) + 1'b1) >> 1);

  // Handshakes
  logic ar_fire;
  logic r_fire;
  logic r_bad;
  logic pair_fire;

  assign ar_fire   = o_m_axi_arvalid && i_m_axi_arready;
  assign r_fire    = i_m_axi_rvalid && o_m_axi_rready;
  assign r_bad     = r_fire && (i_m_axi_rresp != AXI_RESP_OKAY);
  assign pair_fire = o_pair_valid && i_pair_ready;

  // Advance the next address by each burst taken
  always_ff @(posedge i_clk) begin
    if (i_start) next_r <= i_addr;
    else if (ar_fire) next_r <= next_r + AXI_ADDR_W'({o_m_axi_arlen, BEAT_SHIFT'(0)}) +
                                AXI_ADDR_W'(BEAT_BYTES);
  end

  // Beats requested, bursts in flight with their lengths, beats received before any stop or
  // error, and pairs taken
  logic [QUEUE-1:0][AXI_LEN_W-1:0] len_r;
  logic [     PTR_W-1:0]           ar_ptr_r;
  logic [     PTR_W-1:0]           r_ptr_r;
  logic [ AXI_LEN_W-1:0]           r_beat_r;
  logic [    OPEN_W-1:0]           open_r;
  logic [     CNT_W-1:0]           req_r;
  logic [     CNT_W-1:0]           good_r;
  logic [     CNT_W-1:0]           taken_r;
  logic                            stop_seen_r;
  logic                            error_seen_r;
  logic                            ar_held_r;
  logic                            counted;

  assign counted = !i_stop && !stop_seen_r && !error_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_ptr_r     <= '0;
      r_ptr_r      <= '0;
      r_beat_r     <= '0;
      open_r       <= '0;
      req_r        <= '0;
      good_r       <= '0;
      taken_r      <= '0;
      stop_seen_r  <= 1'b0;
      error_seen_r <= 1'b0;
      ar_held_r    <= 1'b0;
    end else begin
      if (ar_fire) begin
        len_r[ar_ptr_r] <= o_m_axi_arlen;
        ar_ptr_r        <= ar_ptr_r + 1'b1;
      end
      if (r_fire && i_m_axi_rlast) begin
        r_ptr_r  <= r_ptr_r + 1'b1;
        r_beat_r <= '0;
      end else if (r_fire) begin
        r_beat_r <= r_beat_r + 1'b1;
      end
      open_r    <= open_r + OPEN_W'(ar_fire) - OPEN_W'(r_fire && i_m_axi_rlast);
      ar_held_r <= o_m_axi_arvalid && !i_m_axi_arready;
      if (i_start) begin
        req_r        <= '0;
        good_r       <= '0;
        taken_r      <= '0;
        stop_seen_r  <= 1'b0;
        error_seen_r <= 1'b0;
      end else begin
        if (ar_fire) req_r <= req_r + CNT_W'(o_m_axi_arlen) + 1'b1;
        if (r_fire && !r_bad && counted) good_r <= good_r + 1'b1;
        if (pair_fire && counted) taken_r <= taken_r + 1'b1;
        if (i_stop) stop_seen_r <= 1'b1;
        if (r_bad) error_seen_r <= 1'b1;
      end
    end
  end

  // Track one beat from its arrival until its pair is taken
  logic               track_r;
  logic [  CNT_W-1:0] track_pos_r;
  logic [POINT_W-1:0] track_first_r;
  logic [POINT_W-1:0] track_second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      track_r <= 1'b0;
    end else if (!track_r && r_fire && !r_bad && counted && i_pick) begin
      track_r        <= 1'b1;
      track_pos_r    <= good_r;
      track_first_r  <= i_m_axi_rdata[POINT_W-1:0];
      track_second_r <= i_m_axi_rdata[SECOND_LSB+:POINT_W];
    end else if (track_r && pair_fire && taken_r == track_pos_r) begin
      track_r <= 1'b0;
    end
  end

  // Expected pair at the head
  logic [CNT_W-1:0] pair_index;
  logic             pair_last;
  logic             pair_second;

  assign pair_index  = stride16_r ? taken_r : {taken_r[CNT_W-2:0], 1'b0};
  assign pair_last   = (taken_r + 1'b1 == total);
  assign pair_second = !stride16_r && !(pair_last && count_r[0]);

  // Reset in the cycle before. The start value holds in the simulator's random start too.
  logic reset_before_r = 1'b0;

  always_ff @(posedge i_clk) reset_before_r <= !i_rst_n;

  // Properties in the prover's form

  // No AR is offered and no R taken in reset, and R is always taken out of it. The pair valid
  // is a flop, low from the first edge in reset and idle after it.
  p_reset_quiet :
  assert property (@(posedge i_clk) i_rst_n || !(o_m_axi_arvalid || o_m_axi_rready));
  p_reset_clean :
  assert property (@(posedge i_clk) !reset_before_r || (!o_pair_valid && o_idle));
  p_rready :
  assert property (@(posedge i_clk) !i_rst_n || o_m_axi_rready);

  // Every AR is an INCR burst of whole beats, 1 to 16 long, inside one 4 KiB page
  p_ar_form :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_axi_arvalid ||
                   (o_m_axi_arlen < AXI_LEN_W'(AXI_MAX_BEATS) && o_m_axi_arid == AXI_RD_ID &&
                    o_m_axi_arsize == AXI_SIZE_BEAT && o_m_axi_arburst == AXI_BURST_INCR));
  p_ar_4k :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_axi_arvalid ||
                   {1'b0, o_m_axi_araddr[PAGE_SHIFT-1:0]} +
                   (PAGE_SHIFT + 1)'({o_m_axi_arlen, BEAT_SHIFT'(0)}) +
                   (PAGE_SHIFT + 1)'(BEAT_BYTES) <= (PAGE_SHIFT + 1)'(1 << PAGE_SHIFT));

  // Bursts follow each other from the input address and stay within the input's beats, which
  // they all cover by the time the last pair leaves
  p_ar_addr :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_axi_arvalid ||
                   o_m_axi_araddr == next_r);
  p_ar_cover :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_axi_arvalid ||
                   req_r + CNT_W'(o_m_axi_arlen) + 1'b1 <= total);
  p_covered :
  assert property (@(posedge i_clk) !i_rst_n || !(pair_fire && counted && o_pair.last) ||
                   req_r == total);

  // No new AR after a stop or an error beat, at most 8 bursts in flight, and every beat
  // requested has room to land
  p_ar_stopped :
  assert property (@(posedge i_clk) !i_rst_n || !(stop_seen_r || error_seen_r) ||
                   !o_m_axi_arvalid || ar_held_r);
  p_outstanding :
  assert property (@(posedge i_clk) !i_rst_n ||
                   {1'b0, open_r} + (OPEN_W + 1)'(o_m_axi_arvalid) <= (OPEN_W + 1)'(QUEUE));
  p_ar_room :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_axi_arvalid || !counted ||
                   req_r + CNT_W'(o_m_axi_arlen) + 1'b1 - taken_r <= CNT_W'(LAND_BEATS));

  // Pairs leave in order, one a beat received, with their index, lanes and last flag, and the
  // tracked beat's points unchanged. None after a stop.
  p_pair_known :
  assert property (@(posedge i_clk) !i_rst_n || !o_pair_valid || !counted || taken_r < good_r);
  p_pair_form :
  assert property (@(posedge i_clk) !i_rst_n || !o_pair_valid || !counted ||
                   (o_pair.index == INDEX_W'(pair_index) && o_pair.last == pair_last &&
                    o_pair.valid == {pair_second, 1'b1}));
  p_pair_data :
  assert property (@(posedge i_clk) !i_rst_n || !o_pair_valid || !counted || !track_r ||
                   taken_r != track_pos_r ||
                   (o_pair.point[0] == track_first_r &&
                    (!o_pair.valid[1] || o_pair.point[1] == track_second_r)));
  p_pair_stopped :
  assert property (@(posedge i_clk) !i_rst_n || !stop_seen_r || !o_pair_valid);

  // Idle only with nothing in flight, and every beat requested and delivered unless stopped
  p_idle :
  assert property (@(posedge i_clk) !i_rst_n || !o_idle ||
                   (open_r == '0 && !o_m_axi_arvalid && !o_pair_valid &&
                    (!counted || (req_r == total && taken_r == good_r))));

`ifndef FORMAL
  // Callers, as the reader's proof assumes them: a start only while idle with a legal job, a stop
  // two cycles after an error beat and held while the reader is busy, and R beats only for taken
  // bursts, with RLAST on the last beat of each
  e_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> o_idle && !i_stop && i_count != '0 && i_addr[BEAT_SHIFT-1:0] == '0);
  e_stop_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && r_bad |-> ##2 i_stop);
  e_stop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_stop && !o_idle |=> i_stop);
  e_r_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_axi_rvalid |-> open_r != '0 && i_m_axi_rlast == (r_beat_r == len_r[r_ptr_r]));

  // The same properties as concurrent assertions
  s_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_m_axi_arvalid || o_m_axi_rready));
  s_reset_clean :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pair_valid && o_idle);
  s_rready :
  assert property (@(posedge i_clk) i_rst_n |-> o_m_axi_rready);
  s_ar_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid |-> o_m_axi_arlen < AXI_LEN_W'(AXI_MAX_BEATS) && o_m_axi_arid == AXI_RD_ID &&
                        o_m_axi_arsize == AXI_SIZE_BEAT && o_m_axi_arburst == AXI_BURST_INCR);
  s_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid |-> {1'b0, o_m_axi_araddr[PAGE_SHIFT-1:0]} +
                        (PAGE_SHIFT + 1)'({o_m_axi_arlen, BEAT_SHIFT'(0)}) +
                        (PAGE_SHIFT + 1)'(BEAT_BYTES) <= (PAGE_SHIFT + 1)'(1 << PAGE_SHIFT));
  s_ar_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid |-> o_m_axi_araddr == next_r);
  s_ar_cover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid |-> req_r + CNT_W'(o_m_axi_arlen) + 1'b1 <= total);
  s_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pair_fire && counted && o_pair.last |-> req_r == total);
  s_ar_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stop_seen_r || error_seen_r) && o_m_axi_arvalid |->
      $past(o_m_axi_arvalid && !i_m_axi_arready));
  s_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    {1'b0, open_r} + (OPEN_W + 1)'(o_m_axi_arvalid) <= (OPEN_W + 1)'(QUEUE));
  s_ar_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid && counted |->
      req_r + CNT_W'(o_m_axi_arlen) + 1'b1 - taken_r <= CNT_W'(LAND_BEATS));
  s_pair_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pair_valid && counted |-> taken_r < good_r);
  s_pair_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pair_valid && counted |->
      o_pair.index == INDEX_W'(pair_index) && o_pair.last == pair_last &&
      o_pair.valid == {pair_second, 1'b1});
  s_pair_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pair_valid && counted && track_r && taken_r == track_pos_r |->
      o_pair.point[0] == track_first_r && (!o_pair.valid[1] || o_pair.point[1] == track_second_r));
  s_pair_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_seen_r |-> !o_pair_valid);
  s_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle |-> open_r == '0 && !o_m_axi_arvalid && !o_pair_valid &&
               (!counted || (req_r == total && taken_r == good_r)));
`endif

endmodule
