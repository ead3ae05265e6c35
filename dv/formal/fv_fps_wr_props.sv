// Tychy-FPS record writer properties

// verilator coverage_off
module fv_fps_wr_props
  import ty_fps_pkg::*;
#(
  parameter int unsigned CNT_W = 32
) (
  input logic i_clk,
  input logic i_rst_n,

  // Port of the writer, named as in ty_fps_wr
  input logic                  i_stop,
  input logic [AXI_ADDR_W-1:0] i_vox_addr,
  input logic [AXI_ADDR_W-1:0] i_smp_addr,
  input logic                  i_start,
  input logic                  i_vrec_valid,
  input logic                  o_vrec_ready,
  input rec_t                  i_vrec,
  input logic                  i_srec_valid,
  input logic                  o_srec_ready,
  input rec_t                  i_srec,
  input logic                  o_idle,
  input logic                  o_m_axi_awvalid,
  input logic                  i_m_axi_awready,
  input logic [  AXI_ID_W-1:0] o_m_axi_awid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
  input logic [ AXI_LEN_W-1:0] o_m_axi_awlen,
  input logic [           2:0] o_m_axi_awsize,
  input logic [           1:0] o_m_axi_awburst,
  input logic                  o_m_axi_wvalid,
  input logic                  i_m_axi_wready,
  input logic [AXI_DATA_W-1:0] o_m_axi_wdata,
  input logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
  input logic                  o_m_axi_wlast,
  input logic                  i_m_axi_bvalid,
  input logic                  o_m_axi_bready,
  input logic [           1:0] i_m_axi_bresp,

  // Record to track, chosen freely as it is taken
  input logic i_pick
);

  localparam int unsigned QUEUE = AXI_OUTSTANDING;
  localparam int unsigned PTR_W = $clog2(QUEUE);
  localparam int unsigned OPEN_W = $clog2(2 * QUEUE + 1);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = 12;

  // Job state: next address of each array, records taken, and whether the job was stopped
  logic [AXI_ADDR_W-1:0] vox_next_r;
  logic [AXI_ADDR_W-1:0] smp_next_r;
  logic [     CNT_W-1:0] vox_taken_r;
  logic [     CNT_W-1:0] taken_r;
  logic                  stopped_r;
  logic                  aw_held_r;

  // Handshakes
  logic vrec_taken;
  logic srec_taken;
  logic rec_counted;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic b_bad;
  rec_t rec;

  assign vrec_taken  = i_vrec_valid && o_vrec_ready;
  assign srec_taken  = i_srec_valid && o_srec_ready;
  assign rec         = i_vrec_valid ? i_vrec : i_srec;
  assign rec_counted = (vrec_taken || srec_taken) && !i_stop && !stopped_r;
  assign aw_fire     = o_m_axi_awvalid && i_m_axi_awready;
  assign w_fire      = o_m_axi_wvalid && i_m_axi_wready;
  assign b_fire      = i_m_axi_bvalid && o_m_axi_bready;
  assign b_bad       = b_fire && (i_m_axi_bresp != AXI_RESP_OKAY);

  // Count the records taken per array and note a stop or an error response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vox_taken_r <= '0;
      taken_r     <= '0;
      stopped_r   <= 1'b0;
      aw_held_r   <= 1'b0;
    end else begin
      if (i_start) begin
        vox_taken_r <= '0;
        taken_r     <= '0;
        stopped_r   <= 1'b0;
      end else begin
        if (rec_counted) taken_r <= taken_r + 1'b1;
        if (rec_counted && i_vrec_valid) vox_taken_r <= vox_taken_r + 1'b1;
        if (i_stop || b_bad) stopped_r <= 1'b1;
      end
      aw_held_r <= o_m_axi_awvalid && !i_m_axi_awready;
    end
  end


  // Bursts: records covered by taken AWs, AW lengths in order, W position and responses owed
  logic [QUEUE-1:0][AXI_LEN_W-1:0] len_r;
  logic [     CNT_W-1:0]           issued_r;
  logic [     PTR_W-1:0]           aw_ptr_r;
  logic [     PTR_W-1:0]           w_ptr_r;
  logic [    OPEN_W-1:0]           w_open_r;
  logic [    OPEN_W-1:0]           b_owed_r;
  logic [    OPEN_W-1:0]           open_r;
  logic [     CNT_W-1:0]           w_pos_r;
  logic [ AXI_LEN_W-1:0]           w_beat_r;
  logic                            w_end;

  assign w_end = w_fire && (w_beat_r == len_r[w_ptr_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
      aw_ptr_r <= '0;
      w_ptr_r  <= '0;
      w_open_r <= '0;
      b_owed_r <= '0;
      open_r   <= '0;
      w_pos_r  <= '0;
      w_beat_r <= '0;
    end else begin
      if (i_start) begin
        issued_r <= '0;
        w_pos_r  <= '0;
      end else begin
        if (aw_fire) issued_r <= issued_r + CNT_W'(o_m_axi_awlen) + 1'b1;
        if (w_fire) w_pos_r <= w_pos_r + 1'b1;
      end
      if (aw_fire) begin
        len_r[aw_ptr_r] <= o_m_axi_awlen;
        aw_ptr_r        <= aw_ptr_r + 1'b1;
      end
      if (w_end) w_ptr_r <= w_ptr_r + 1'b1;
      if (w_end) w_beat_r <= '0;
      else if (w_fire) w_beat_r <= w_beat_r + 1'b1;
      w_open_r <= w_open_r + OPEN_W'(aw_fire) - OPEN_W'(w_end);
      b_owed_r <= b_owed_r + OPEN_W'(w_end) - OPEN_W'(b_fire);
      open_r   <= open_r + OPEN_W'(aw_fire) - OPEN_W'(b_fire);
    end
  end

  // Address of the record at the start of the shown AW: the array's base plus 16 bytes for
  // each of its records in earlier bursts
  logic                  aw_voxel;
  logic [AXI_ADDR_W-1:0] aw_expect;
  logic [     CNT_W-1:0] aw_end;
  logic [AXI_ADDR_W-1:0] aw_bytes;

  assign aw_voxel  = issued_r < vox_taken_r;
  assign aw_expect = aw_voxel ? vox_next_r : smp_next_r;
  assign aw_end    = issued_r + CNT_W'(o_m_axi_awlen) + 1'b1;
  assign aw_bytes  = AXI_ADDR_W'({o_m_axi_awlen, BEAT_SHIFT'(0)}) + AXI_ADDR_W'(BEAT_BYTES);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      vox_next_r <= i_vox_addr;
      smp_next_r <= i_smp_addr;
    end else if (aw_fire && aw_voxel) begin
      vox_next_r <= vox_next_r + aw_bytes;
    end else if (aw_fire) begin
      smp_next_r <= smp_next_r + aw_bytes;
    end
  end

  // Track one record from the cycle it is taken until its beat is sent
  logic                  track_r;
  logic [     CNT_W-1:0] track_pos_r;
  logic [     REC_W-1:0] track_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      track_r <= 1'b0;
    end else if (!track_r && rec_counted && i_pick) begin
      track_r      <= 1'b1;
      track_pos_r  <= taken_r;
      track_data_r <= rec.data;
    end else if (track_r && w_fire && (w_pos_r == track_pos_r)) begin
      track_r <= 1'b0;
    end
  end

  // Reset in the cycle before. The start value holds in the simulator's random start too.
  logic reset_before_r = 1'b0;

  always_ff @(posedge i_clk) reset_before_r <= !i_rst_n;

  // Properties in the prover's form

  // Nothing is offered or taken on AXI in reset, and B is always taken out of it. The record
  // readies come from flops and may be high in reset, but a record taken there leaves the
  // writer idle after the reset.
  p_reset_quiet :
  assert property (@(posedge i_clk) i_rst_n ||
                   !(o_m_axi_awvalid || o_m_axi_wvalid || o_m_axi_bready));
  p_reset_clean :
  assert property (@(posedge i_clk) !reset_before_r || o_idle);
  p_bready :
  assert property (@(posedge i_clk) !i_rst_n || o_m_axi_bready);

  // Every AW is an INCR burst of whole beats, 1 to 16 long, inside one 4 KiB page
  p_aw_form :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_axi_awvalid ||
                   (o_m_axi_awlen < AXI_LEN_W'(AXI_MAX_BEATS) && o_m_axi_awid == AXI_WR_ID &&
                    o_m_axi_awsize == AXI_SIZE_BEAT && o_m_axi_awburst == AXI_BURST_INCR &&
                    o_m_axi_awaddr[BEAT_SHIFT-1:0] == '0));
  p_aw_4k :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_axi_awvalid ||
                   {1'b0, o_m_axi_awaddr[PAGE_SHIFT-1:0]} +
                   (PAGE_SHIFT + 1)'({o_m_axi_awlen, BEAT_SHIFT'(0)}) +
                   (PAGE_SHIFT + 1)'(BEAT_BYTES) <= (PAGE_SHIFT + 1)'(1 << PAGE_SHIFT));

  // An AW names the next records in order at their address, only once all of them are taken,
  // and never spans the two arrays
  p_aw_addr :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_axi_awvalid || o_m_axi_awaddr == aw_expect);
  p_aw_buffered :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_axi_awvalid ||
                   (aw_end <= taken_r && (!aw_voxel || aw_end <= vox_taken_r)));

  // No new AW after a stop or an error response, and at most 8 bursts outstanding
  p_aw_stopped :
  assert property (@(posedge i_clk) !i_rst_n || !stopped_r || !o_m_axi_awvalid || aw_held_r);
  p_outstanding :
  assert property (@(posedge i_clk) !i_rst_n ||
                   {1'b0, open_r} + (OPEN_W + 1)'(o_m_axi_awvalid) <= (OPEN_W + 1)'(QUEUE));

  // W beats follow their AW, WLAST on the last beat of each burst, every strobe set, and the
  // tracked record goes out unchanged at its place
  p_w_known :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_axi_wvalid || w_open_r != '0);
  p_w_last :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_axi_wvalid ||
                   (o_m_axi_wlast == (w_beat_r == len_r[w_ptr_r]) && o_m_axi_wstrb == '1));
  p_w_data :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_axi_wvalid || !track_r ||
                   w_pos_r != track_pos_r || o_m_axi_wdata[REC_W-1:0] == track_data_r);

  // Idle only with nothing outstanding, and every record taken written unless the job stopped
  p_idle :
  assert property (@(posedge i_clk) !i_rst_n || !o_idle ||
                   (open_r == '0 && !o_m_axi_awvalid && !o_m_axi_wvalid &&
                    (stopped_r || w_pos_r == taken_r)));

`ifndef FORMAL
  // Callers, as the writer's proof assumes them: records in array order after a start and before
  // a stop, held while they wait, a stop two cycles after an error response and held while the
  // writer is busy, and responses only to bursts whose last beat was sent
  logic started_r;
  logic vox_open_r;
  logic vox_closed_r;
  logic smp_seen_r;
  logic smp_closed_r;
  logic stop_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (i_start) begin
      started_r <= 1'b1;
    end
    if (!i_rst_n || i_start) begin
      vox_open_r   <= 1'b0;
      vox_closed_r <= 1'b0;
      smp_seen_r   <= 1'b0;
      smp_closed_r <= 1'b0;
      stop_seen_r  <= 1'b0;
    end else begin
      if (vrec_taken && !i_stop) begin
        vox_open_r   <= !i_vrec.last;
        vox_closed_r <= i_vrec.last;
      end
      if (srec_taken && !i_stop) begin
        smp_seen_r   <= 1'b1;
        smp_closed_r <= i_srec.last;
      end
      if (i_stop) stop_seen_r <= 1'b1;
    end
  end

  e_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> o_idle && !i_stop && !i_vrec_valid && !i_srec_valid);
  e_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vrec_valid || i_srec_valid |-> started_r && !stop_seen_r && !(i_vrec_valid && i_srec_valid));
  e_record_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_vrec_valid |-> !vox_closed_r && !smp_seen_r) and
    (i_srec_valid |-> !vox_open_r && !smp_closed_r));
  e_vrec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_vrec_valid && !o_vrec_ready && !i_stop |=> i_stop || (i_vrec_valid && $stable(i_vrec)));
  e_srec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_srec_valid && !o_srec_ready && !i_stop |=> i_stop || (i_srec_valid && $stable(i_srec)));
  e_stop_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && b_bad |-> ##2 i_stop);
  e_stop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_stop && !o_idle |=> i_stop);
  e_b_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_axi_bvalid |-> b_owed_r != '0);

  // The same properties as concurrent assertions
  s_reset_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_m_axi_awvalid || o_m_axi_wvalid || o_m_axi_bready));
  s_reset_clean :
  assert property (@(posedge i_clk) !i_rst_n |=> o_idle);
  s_bready :
  assert property (@(posedge i_clk) i_rst_n |-> o_m_axi_bready);
  s_aw_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid |-> o_m_axi_awlen < AXI_LEN_W'(AXI_MAX_BEATS) && o_m_axi_awid == AXI_WR_ID &&
                        o_m_axi_awsize == AXI_SIZE_BEAT && o_m_axi_awburst == AXI_BURST_INCR &&
                        o_m_axi_awaddr[BEAT_SHIFT-1:0] == '0);
  s_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid |-> {1'b0, o_m_axi_awaddr[PAGE_SHIFT-1:0]} +
                        (PAGE_SHIFT + 1)'({o_m_axi_awlen, BEAT_SHIFT'(0)}) +
                        (PAGE_SHIFT + 1)'(BEAT_BYTES) <= (PAGE_SHIFT + 1)'(1 << PAGE_SHIFT));
  s_aw_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid |-> o_m_axi_awaddr == aw_expect);
  s_aw_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid |-> aw_end <= taken_r && (!aw_voxel || aw_end <= vox_taken_r));
  s_aw_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stopped_r && o_m_axi_awvalid |-> $past(o_m_axi_awvalid && !i_m_axi_awready));
  s_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    {1'b0, open_r} + (OPEN_W + 1)'(o_m_axi_awvalid) <= (OPEN_W + 1)'(QUEUE));
  s_w_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_axi_wvalid |-> w_open_r != '0);
  s_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_wvalid |-> o_m_axi_wlast == (w_beat_r == len_r[w_ptr_r]) && o_m_axi_wstrb == '1);
  s_w_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_wvalid && track_r && w_pos_r == track_pos_r |->
      o_m_axi_wdata[REC_W-1:0] == track_data_r);
  s_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle |-> open_r == '0 && !o_m_axi_awvalid && !o_m_axi_wvalid &&
               (stopped_r || w_pos_r == taken_r));
`endif

endmodule
