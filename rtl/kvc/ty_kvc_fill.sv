// Fill trackers and read requests

module ty_kvc_fill
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_clear,
    input addr_t i_kv_addr,
    input addr_t i_coord_addr,
    input logic  i_hold,

    input  logic      [1:0] i_miss_valid,
    input  fill_req_t [1:0] i_miss,
    output logic      [1:0] o_miss_room,

    output logic    o_req_valid,
    input  logic    i_req_ready,
    output rd_req_t o_req,

    input logic     i_beat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // A beat error ends the job through the read port, so the cache ignores it
    input rd_beat_t i_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                  o_wr_valid,
    output fill_wr_t              o_wr,
    output logic                  o_coord_done_valid,
    output logic     [SLOT_W-1:0] o_coord_done_slot,
    output logic                  o_kv_done_valid,
    output logic     [SLOT_W-1:0] o_kv_done_slot,

    output logic o_evt_page_fetch,
    output logic o_evt_coord_fetch
);

  typedef logic [FILL_W-1:0] tracker_t;

  // Miss queues, one a lane
  logic      [1:0] queue_valid;
  logic      [1:0] queue_pop;
  fill_req_t [1:0] queue_data;
  logic            pick;
  logic            pick_r;
  fill_req_t       picked;

  for (genvar i = 0; i < 2; i++) begin : g_queue
    ty_fifo #(
        .DATA_W($bits(fill_req_t)),
        .DEPTH (FILL_QUEUE_DEPTH)
    ) u_queue (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_clear),
        .i_valid(i_miss_valid[i]),
        .o_ready(o_miss_room[i]),
        .i_data(i_miss[i]),
        .o_valid(queue_valid[i]),
        .i_ready(queue_pop[i]),
        .o_data(queue_data[i]),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_count()  // occupancy is not needed
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // Trackers
  logic     [  FILL_IDS-1:0] busy_r;
  logic     [    SLOT_W-1:0] slot_r          [FILL_IDS];
  logic     [PAGE_CNT_W-1:0] count_r         [FILL_IDS];
  logic     [BEAT_CNT_W-1:0] beat_r          [FILL_IDS];
  logic                      free_any;
  tracker_t                  free_id;

  // Page request waiting behind its coordinate request
  logic                      pending_r;
  tracker_t                  pending_id_r;
  page_t                     pending_page_r;
  logic     [PAGE_CNT_W-1:0] pending_count_r;

  logic                      out_valid_r;
  rd_req_t                   out_r;
  logic                      out_page_r;
  logic                      out_free;
  logic                      start;

  // Find the lowest free tracker
  always_comb begin
    free_any = 1'b0;
    free_id  = '0;
    for (int t = FILL_IDS - 1; t >= 0; t--) begin
      if (!busy_r[t]) begin
        free_any = 1'b1;
        free_id  = tracker_t'(t);
      end
    end
  end

  // Alternate between the two queues
  assign pick = queue_valid[1] && (pick_r || !queue_valid[0]);
  assign picked = queue_data[pick];
  assign out_free = !out_valid_r || i_req_ready;
  assign start = out_free && !pending_r && (|queue_valid) && free_any && !i_hold;
  assign queue_pop[0] = start && !pick;
  assign queue_pop[1] = start && pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_valid_r <= 1'b0;
      pending_r   <= 1'b0;
      pick_r      <= 1'b0;
    end else if (out_free) begin
      if (pending_r) begin
        out_valid_r <= 1'b1;
        pending_r   <= 1'b0;
      end else begin
        out_valid_r <= start;
        pending_r   <= start;
        if (start) pick_r <= !pick;
      end
    end
  end

  // Register the bases, which hold still for the whole job
  localparam int unsigned BLOCK_SHIFT = $clog2(COORD_BLOCK_BYTES);
  localparam int unsigned BLOCK_TOP = BLOCK_SHIFT + PAGE_W;

  addr_t                          kv_addr_r;
  addr_t                          coord_addr_r;
  logic  [AXI_ADDR_W-1:BLOCK_TOP] coord_high_inc_r;

  always_ff @(posedge i_clk) begin
    kv_addr_r        <= i_kv_addr;
    coord_addr_r     <= i_coord_addr;
    coord_high_inc_r <= i_coord_addr[AXI_ADDR_W-1:BLOCK_TOP] + 1'b1;
  end

  // Form both queues' block addresses ahead of the pick, with the upper bits chosen by the
  // carry of the page sum, to keep a long adder off the pick path
  addr_t [1:0] coord_block;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      logic [PAGE_W:0] low;
      low = {1'b0, coord_addr_r[BLOCK_TOP-1:BLOCK_SHIFT]} + {1'b0, queue_data[i].page};
      coord_block[i] = {
        low[PAGE_W] ? coord_high_inc_r : coord_addr_r[AXI_ADDR_W-1:BLOCK_TOP],
        low[PAGE_W-1:0],
        coord_addr_r[BLOCK_SHIFT-1:0]
      };
    end
  end

  // Coordinate request first, then the page burst on the same ID
  always_ff @(posedge i_clk) begin
    if (out_free) begin
      if (pending_r) begin
        out_r.addr   <= kv_addr_r + (addr_t'(pending_page_r) << $clog2(PAGE_BYTES));
        out_r.len    <= AXI_LEN_W'({pending_count_r, 2'b00} - 1'b1);
        out_r.sub_id <= RD_SUBID_W'(pending_id_r);
        out_page_r   <= 1'b1;
      end else begin
        out_r.addr   <= coord_block[pick];
        out_r.len    <= AXI_LEN_W'(picked.count > PAGE_CNT_W'(GATHER_POINTS));
        out_r.sub_id <= RD_SUBID_W'(free_id);
        out_page_r   <= 1'b0;
      end
    end
    if (start) begin
      pending_id_r    <= free_id;
      pending_page_r  <= picked.page;
      pending_count_r <= picked.count;
    end
  end

  assign o_req_valid = out_valid_r;
  assign o_req       = out_r;

  // Route each beat by its ID, coordinate beats first
  tracker_t                  beat_id;
  logic     [BEAT_CNT_W-1:0] beat_index;
  logic     [BEAT_CNT_W-1:0] coord_beats;
  logic     [           4:0] page_index;
  logic     [BEAT_CNT_W-1:0] total_beats;
  logic                      is_coord;
  logic                      is_last;
  logic     [PAGE_POS_W-1:0] pos;
  logic     [    SLOT_W-1:0] beat_slot;
  logic                      beat_take;

  assign beat_id = tracker_t'(i_beat.sub_id);
  assign beat_index = beat_r[beat_id];
  assign beat_slot = slot_r[beat_id];
  assign coord_beats = (count_r[beat_id] > PAGE_CNT_W'(GATHER_POINTS)) ? BEAT_CNT_W'(2)
                                                                        : BEAT_CNT_W'(1);
  assign total_beats = coord_beats + {count_r[beat_id], 2'b00};
  assign is_coord = beat_index < coord_beats;
  assign is_last = beat_index == total_beats - 1'b1;
  assign page_index = 5'(beat_index - coord_beats);
  assign pos = page_index[2+:PAGE_POS_W];

  // Drop beats of reads that a flush abandoned; their trackers are idle
  assign beat_take = i_beat_valid && busy_r[beat_id];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r             <= '0;
      o_wr_valid         <= 1'b0;
      o_coord_done_valid <= 1'b0;
      o_kv_done_valid    <= 1'b0;
    end else begin
      o_wr_valid         <= beat_take;
      o_coord_done_valid <= beat_take && is_coord && beat_index == coord_beats - 1'b1;
      o_kv_done_valid    <= beat_take && is_last;
      if (start) busy_r[free_id] <= 1'b1;
      if (beat_take && is_last) busy_r[beat_id] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      slot_r[free_id]  <= picked.slot;
      count_r[free_id] <= picked.count;
      beat_r[free_id]  <= '0;
    end
    if (beat_take) begin
      beat_r[beat_id]   <= beat_index + 1'b1;
      o_wr.kv           <= !is_coord;
      o_wr.bank         <= {bank_group(beat_slot, pos), page_index[1:0]};
      o_wr.row          <= bank_row(beat_slot, pos);
      o_wr.half         <= beat_index[0];
      o_wr.slot         <= beat_slot;
      o_wr.data         <= i_beat.data;
      o_coord_done_slot <= beat_slot;
      o_kv_done_slot    <= beat_slot;
    end
  end

  // Count issued reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt_page_fetch  <= 1'b0;
      o_evt_coord_fetch <= 1'b0;
    end else begin
      o_evt_page_fetch  <= out_valid_r && i_req_ready && out_page_r;
      o_evt_coord_fetch <= out_valid_r && i_req_ready && !out_page_r;
    end
  end

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    beat_take |-> i_beat.last == (is_last || beat_index == coord_beats - 1'b1));
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) start |-> !busy_r[free_id]);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    start |-> picked.count != '0 && picked.count <= PAGE_CNT_W'(PAGE_POINTS));
`endif

endmodule
