// Query expansion into voxel groups and page lists

module ty_hash_expand
  import ty_pta_pkg::*;
  import ty_hash_pkg::*;
#(
    parameter int unsigned QUERY_DEPTH = 8,
    parameter int unsigned GROUP_DEPTH = 2,
    parameter int unsigned PAGE_DEPTH  = 32,
    parameter int unsigned INFO_DEPTH  = 4
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush,
    input logic              i_attn_start,
    input logic [EDGE_W-1:0] i_edge_exp,
    input logic [      15:0] i_query_count,

    // Queries in, expansion records and page beats out
    input  logic       i_query_valid,
    output logic       o_query_ready,
    input  query_t     i_query,
    output logic       o_exp_valid,
    input  logic       i_exp_ready,
    output exp_query_t o_exp,
    output logic       o_page_valid,
    input  logic       i_page_ready,
    output page_pair_t o_page,
    input  logic       i_dist_done,
    output logic       o_evt_capped,

    // Bucket memories, read only
    output logic        [        RAMS-1:0] o_ram_en,
    output ram_addr_t   [        RAMS-1:0] o_ram_addr,
    input  bucket_t     [        RAMS-1:0] i_ram_rdata,
    input  logic        [HASH_BUCKETS-1:0] i_written,
    input  hash_entry_t [  HASH_STASH-1:0] i_stash
);

  localparam int unsigned AHEAD_W = $clog2(LOOKAHEAD + 1);

  // FIFO fill levels are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  logic clear;

  assign clear = i_flush || i_attn_start;

  // Input slice, held off in reset because its ready resets high
  logic   live_r;
  logic   skid_ready;
  logic   in_valid;
  logic   in_ready;
  query_t in_query;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  assign o_query_ready = skid_ready && live_r;

  ty_skid #(
      .DATA_W($bits(query_t))
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(i_query_valid && live_r),
      .o_ready(skid_ready),
      .i_data (i_query),
      .o_valid(in_valid),
      .i_ready(in_ready),
      .o_data (in_query)
  );

  // Job settings, taken at the start so no path runs from the configuration
  logic       [EDGE_W-1:0] edge_r;
  query_idx_t              last_qidx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_r      <= '0;
      last_qidx_r <= '0;
    end else if (i_attn_start) begin
      edge_r      <= i_edge_exp;
      last_qidx_r <= query_idx_t'(i_query_count - 1'b1);
    end
  end

  // Quantize
  logic       vox_valid_r;
  query_t     vox_query_r;
  voxel_key_t vox_key_r;
  logic       vox_move;

  assign in_ready = !vox_valid_r || vox_move;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      vox_valid_r <= 1'b0;
    end else if (in_ready) begin
      vox_valid_r <= in_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_ready && in_valid) begin
      vox_query_r <= in_query;
      vox_key_r.x <= in_query.x >>> edge_r;
      vox_key_r.y <= in_query.y >>> edge_r;
      vox_key_r.z <= in_query.z >>> edge_r;
    end
  end

  // Group decision; a query is held until the next one shows whether its group ends
  logic           prev_valid_r;
  voxel_key_t     prev_key_r;
  logic           hold_valid_r;
  pending_query_t hold_r;
  logic           new_group;
  logic           hold_last;
  logic           push_last;
  logic           qf_push;
  logic           qf_ready;
  pending_query_t qf_data;
  logic           gf_ready;

  assign new_group = !prev_valid_r || (vox_key_r != prev_key_r);
  assign hold_last = hold_valid_r && (hold_r.query.qidx == last_qidx_r);
  assign vox_move  = vox_valid_r && !hold_last && (!hold_valid_r || qf_ready) &&
      (!new_group || gf_ready);
  assign push_last = hold_last && qf_ready;

  always_comb begin
    qf_push = (vox_move && hold_valid_r) || push_last;
    qf_data = hold_r;
    qf_data.group_last = push_last || new_group;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      prev_valid_r <= 1'b0;
      hold_valid_r <= 1'b0;
    end else begin
      if (vox_move) begin
        prev_valid_r <= 1'b1;
        hold_valid_r <= 1'b1;
      end else if (push_last) begin
        hold_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (vox_move) begin
      prev_key_r         <= vox_key_r;
      hold_r.query       <= vox_query_r;
      hold_r.group_first <= new_group;
      hold_r.group_last  <= 1'b0;
    end
  end

  // Pending queries
  logic           qo_valid;
  logic           qo_ready;
  pending_query_t qo_data;

  ty_fifo #(
      .DATA_W($bits(pending_query_t)),
      .DEPTH (QUERY_DEPTH)
  ) u_query_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(qf_push),
      .o_ready(qf_ready),
      .i_data (qf_data),
      .o_valid(qo_valid),
      .i_ready(qo_ready),
      .o_data (qo_data),
      .o_count()
  );

  // Group voxels waiting for the lookup lanes
  logic       go_valid;
  logic       go_ready;
  voxel_key_t go_voxel;

  ty_fifo #(
      .DATA_W($bits(voxel_key_t)),
      .DEPTH (GROUP_DEPTH)
  ) u_group_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(vox_move && new_group),
      .o_ready(gf_ready),
      .i_data (vox_key_r),
      .o_valid(go_valid),
      .i_ready(go_ready),
      .o_data (go_voxel),
      .o_count()
  );

  // Lookups and page lists
  logic                      res_valid;
  voxel_hit_t  [OFFSETS-1:0] res;
  logic                      res_done;
  logic                      beat_valid;
  logic                      beat_ready;
  page_pair_t                beat;
  logic                      info_valid;
  logic                      info_ready;
  group_info_t               info;

  ty_hash_lookup u_lookup (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear),
      .i_grp_valid(go_valid),
      .o_grp_ready(go_ready),
      .i_grp_voxel(go_voxel),
      .o_ram_en   (o_ram_en),
      .o_ram_addr (o_ram_addr),
      .i_ram_rdata(i_ram_rdata),
      .i_written  (i_written),
      .i_stash    (i_stash),
      .o_res_valid(res_valid),
      .o_res      (res),
      .i_res_done (res_done)
  );

  ty_hash_pages u_pages (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_res_valid (res_valid),
      .i_res       (res),
      .o_res_done  (res_done),
      .o_beat_valid(beat_valid),
      .i_beat_ready(beat_ready),
      .o_beat      (beat),
      .o_info_valid(info_valid),
      .i_info_ready(info_ready),
      .o_info      (info)
  );

  logic        po_valid;
  logic        po_ready;
  page_pair_t  po_data;
  logic        io_valid;
  logic        io_ready;
  group_info_t io_data;

  ty_fifo #(
      .DATA_W($bits(page_pair_t)),
      .DEPTH (PAGE_DEPTH)
  ) u_page_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(beat_valid),
      .o_ready(beat_ready),
      .i_data (beat),
      .o_valid(po_valid),
      .i_ready(po_ready),
      .o_data (po_data),
      .o_count()
  );

  ty_fifo #(
      .DATA_W($bits(group_info_t)),
      .DEPTH (INFO_DEPTH)
  ) u_info_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(info_valid),
      .o_ready(info_ready),
      .i_data (info),
      .o_valid(io_valid),
      .i_ready(io_ready),
      .o_data (io_data),
      .o_count()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Expansion records, at most LOOKAHEAD ahead of the distance lanes
  logic                      exp_valid_r;
  exp_query_t                exp_r;
  group_info_t               group_r;
  logic        [AHEAD_W-1:0] ahead_r;
  logic                      exp_load;
  logic                      capped_r;
  logic                      need_info;

  assign need_info = qo_data.group_first;
  assign exp_load  = qo_valid && (!need_info || io_valid) && (!exp_valid_r || i_exp_ready) &&
      (ahead_r < AHEAD_W'(LOOKAHEAD));
  assign qo_ready = exp_load;
  assign io_ready = exp_load && need_info;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      exp_valid_r <= 1'b0;
      ahead_r     <= '0;
      capped_r    <= 1'b0;
    end else begin
      if (exp_load) exp_valid_r <= 1'b1;
      else if (i_exp_ready) exp_valid_r <= 1'b0;
      ahead_r  <= ahead_r + AHEAD_W'(exp_load) - AHEAD_W'(i_dist_done && ahead_r != '0);
      capped_r <= exp_valid_r && i_exp_ready && exp_r.capped;
    end
  end

  always_ff @(posedge i_clk) begin
    if (exp_load) begin
      exp_r.query       <= qo_data.query;
      exp_r.group_first <= qo_data.group_first;
      exp_r.group_last  <= qo_data.group_last;
      exp_r.n_pages     <= need_info ? io_data.n_pages : group_r.n_pages;
      exp_r.capped      <= need_info ? io_data.capped : group_r.capped;
      if (need_info) group_r <= io_data;
    end
  end

  assign o_exp_valid  = exp_valid_r;
  assign o_exp        = exp_r;
  assign o_evt_capped = capped_r;

  // Page beats of a group leave only after the group's first record is in the output
  // register, the order in which the cache takes them. The cache takes records and beats on
  // separate handshakes and holds up to four groups waiting for page entries, so this
  // ordering cannot deadlock.
  logic [AHEAD_W-1:0] released_r;
  logic               release_group;
  logic               page_last_taken;
  logic               ps_ready;

  assign release_group   = exp_load && need_info && (io_data.n_pages != '0);
  assign po_ready        = ps_ready && (released_r != '0);
  assign page_last_taken = po_valid && po_ready && po_data.last;

  // The release arrives late from i_exp_ready, so it only selects between two sums
  logic [AHEAD_W-1:0] released_kept;
  logic [AHEAD_W-1:0] released_more;

  assign released_kept = released_r - AHEAD_W'(page_last_taken);
  assign released_more = released_kept + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      released_r <= '0;
    end else begin
      released_r <= release_group ? released_more : released_kept;
    end
  end

  ty_skid #(
      .DATA_W($bits(page_pair_t))
  ) u_page_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(po_valid && (released_r != '0)),
      .o_ready(ps_ready),
      .i_data (po_data),
      .o_valid(o_page_valid),
      .i_ready(i_page_ready),
      .o_data (o_page)
  );

`ifndef SYNTHESIS
  a_exp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    o_exp_valid && !i_exp_ready |=> o_exp_valid && $stable(
      o_exp
  ));

  a_page_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    o_page_valid && !i_page_ready |=> o_page_valid && $stable(
      o_page
  ));

  a_query_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    i_query_valid && !o_query_ready |=> i_query_valid && $stable(
      i_query
  ));

  a_lookahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) ahead_r <= AHEAD_W'(LOOKAHEAD));

  a_qfifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) qf_push |-> qf_ready);

  a_released_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    !(release_group && released_r == '1));
`endif

endmodule
