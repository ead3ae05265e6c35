// Paged KV cache

module ty_kvc
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_flush,
    input logic     i_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the page and coordinate bases of the job matter here
    input job_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic       i_exp_valid,
    output logic       o_exp_ready,
    input  exp_query_t i_exp,
    input  logic       i_page_valid,
    output logic       o_page_ready,
    input  page_pair_t i_page,

    output logic     o_fill_req_valid,
    input  logic     i_fill_req_ready,
    output rd_req_t  o_fill_req,
    input  logic     i_fill_beat_valid,
    input  rd_beat_t i_fill_beat,

    output logic      o_cand_valid,
    input  logic      i_cand_ready,
    output cand_blk_t o_cand,

    input  logic     i_sel_valid,
    output logic     o_sel_ready,
    input  sel_t     i_sel,
    output logic     o_k_valid,
    input  logic     i_k_ready,
    output kv_beat_t o_k,

    input  logic       i_vreq_valid,
    output logic       o_vreq_ready,
    input  query_idx_t i_vreq_qidx,
    output logic       o_v_valid,
    input  logic       i_v_ready,
    output kv_beat_t   o_v,

    output logic o_evt_page_fetch,
    output logic o_evt_coord_fetch
);

  logic clear;

  assign clear = i_flush || i_start;

  // Page entries from the expansion
  logic       page_valid;
  logic       page_ready;
  page_pair_t page;

  ty_skid #(
      .DATA_W($bits(page_pair_t))
  ) u_page_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(i_page_valid),
      .o_ready(o_page_ready),
      .i_data (i_page),
      .o_valid(page_valid),
      .i_ready(page_ready),
      .o_data (page)
  );

  // Groups and queries
  logic                              look_valid;
  logic                              look_ready;
  lookup_t                           look;
  logic                              list_wr_valid;
  list_wr_t                          list_wr;
  logic                              walk_valid;
  walk_t                             walk;
  logic                              walk_pop;
  logic                              v_done;
  logic     [       1:0]             rel_valid;
  logic     [       1:0][SLOT_W-1:0] rel_slot;

  // Keep the job's edge exponent for the group voxels
  logic     [EDGE_W-1:0]             edge_exp_r;

  always_ff @(posedge i_clk) begin
    if (i_start) edge_exp_r <= i_cfg.edge_exp;
  end

  ty_kvc_group u_group (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_edge_exp  (edge_exp_r),
      .i_exp_valid (i_exp_valid),
      .o_exp_ready (o_exp_ready),
      .i_exp       (i_exp),
      .i_page_valid(page_valid),
      .o_page_ready(page_ready),
      .i_page      (page),
      .o_look_valid(look_valid),
      .i_look_ready(look_ready),
      .o_look      (look),
      .i_wr_valid  (list_wr_valid),
      .i_wr        (list_wr),
      .o_walk_valid(walk_valid),
      .o_walk      (walk),
      .i_walk_pop  (walk_pop),
      .i_done      (v_done),
      .o_rel_valid (rel_valid),
      .o_rel_slot  (rel_slot)
  );

  // Tags and slot state
  logic       [          1:0]               miss_valid;
  fill_req_t  [          1:0]               miss;
  logic       [          1:0]               miss_room;
  logic                                     coord_done_valid;
  logic       [   SLOT_W-1:0]               coord_done_slot;
  logic                                     kv_done_valid;
  logic       [   SLOT_W-1:0]               kv_done_slot;
  logic       [KVC_SLOTS-1:0]               coord_ready;
  logic       [KVC_SLOTS-1:0]               kv_ready;

  // Slot events and next-use keys
  logic       [KVC_SLOTS-1:0][   KEY_W-1:0] slot_key;
  logic                                     ref_valid;
  voxel_key_t                               ref_voxel;
  logic       [          1:0]               take_valid;
  logic       [          1:0][  SLOT_W-1:0] take_slot;
  logic       [          1:0]               alloc_valid;
  logic       [          1:0][  SLOT_W-1:0] alloc_slot;
  logic       [          1:0][OFFSET_W-1:0] alloc_off;
  logic       [KVC_SLOTS-1:0]               tag_valid;

  ty_kvc_tags u_tags (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (clear),
      .i_look_valid      (look_valid),
      .o_look_ready      (look_ready),
      .i_look            (look),
      .o_wr_valid        (list_wr_valid),
      .o_wr              (list_wr),
      .o_miss_valid      (miss_valid),
      .o_miss            (miss),
      .i_miss_room       (miss_room),
      .i_rel_valid       (rel_valid),
      .i_rel_slot        (rel_slot),
      .i_coord_done_valid(coord_done_valid),
      .i_coord_done_slot (coord_done_slot),
      .i_kv_done_valid   (kv_done_valid),
      .i_kv_done_slot    (kv_done_slot),
      .o_coord_ready     (coord_ready),
      .o_kv_ready        (kv_ready),
      .i_key             (slot_key),
      .o_ref_valid       (ref_valid),
      .o_ref_voxel       (ref_voxel),
      .o_take_valid      (take_valid),
      .o_take_slot       (take_slot),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_slot      (alloc_slot),
      .o_alloc_off       (alloc_off),
      .o_tag_valid       (tag_valid)
  );

  // Next-use keys
  ty_kvc_class u_class (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_ref_valid  (ref_valid),
      .i_ref_voxel  (ref_voxel),
      .i_take_valid (take_valid),
      .i_take_slot  (take_slot),
      .i_alloc_valid(alloc_valid),
      .i_alloc_slot (alloc_slot),
      .i_alloc_off  (alloc_off),
      .i_alloc_voxel(ref_voxel),
      .i_tag_valid  (tag_valid),
      .o_key        (slot_key)
  );

  // Fills
  logic     k_starved;
  logic     v_starved;
  logic     fill_wr_valid;
  fill_wr_t fill_wr;

  ty_kvc_fill u_fill (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (clear),
      .i_kv_addr         (i_cfg.kv_addr),
      .i_coord_addr      (i_cfg.coord_addr),
      .i_hold            (k_starved || v_starved),
      .i_miss_valid      (miss_valid),
      .i_miss            (miss),
      .o_miss_room       (miss_room),
      .o_req_valid       (o_fill_req_valid),
      .i_req_ready       (i_fill_req_ready),
      .o_req             (o_fill_req),
      .i_beat_valid      (i_fill_beat_valid),
      .i_beat            (i_fill_beat),
      .o_wr_valid        (fill_wr_valid),
      .o_wr              (fill_wr),
      .o_coord_done_valid(coord_done_valid),
      .o_coord_done_slot (coord_done_slot),
      .o_kv_done_valid   (kv_done_valid),
      .o_kv_done_slot    (kv_done_slot),
      .o_evt_page_fetch  (o_evt_page_fetch),
      .o_evt_coord_fetch (o_evt_coord_fetch)
  );

  // Storage
  logic [   KV_BANKS-1:0]               kv_busy;
  logic                                 coord_busy;
  logic [BANK_GROUPS-1:0]               k_en;
  logic [BANK_GROUPS-1:0][KV_ROW_W-1:0] k_row;
  row_t [BANK_GROUPS-1:0]               k_data;
  logic [BANK_GROUPS-1:0]               v_en;
  logic [BANK_GROUPS-1:0][KV_ROW_W-1:0] v_row;
  row_t [BANK_GROUPS-1:0]               v_data;
  logic [            1:0]               coord_en;
  logic [            1:0][  SLOT_W-1:0] coord_row;
  row_t [            1:0]               coord_data;
  logic [BANK_GROUPS-1:0]               k_busy;
  logic [BANK_GROUPS-1:0]               v_busy;

  ty_kvc_banks u_banks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (fill_wr_valid),
      .i_wr        (fill_wr),
      .o_kv_busy   (kv_busy),
      .o_coord_busy(coord_busy),
      .i_k_en      (k_en),
      .i_k_row     (k_row),
      .o_k_data    (k_data),
      .i_v_en      (v_en),
      .i_v_row     (v_row),
      .o_v_data    (v_data),
      .i_coord_en  (coord_en),
      .i_coord_row (coord_row),
      .o_coord_data(coord_data)
  );

  always_comb begin
    for (int g = 0; g < BANK_GROUPS; g++) begin
      k_busy[g] = kv_busy[g*BANK_HALVES+HALF_K_LO] || kv_busy[g*BANK_HALVES+HALF_K_LO+1];
      v_busy[g] = kv_busy[g*BANK_HALVES+HALF_V_LO] || kv_busy[g*BANK_HALVES+HALF_V_LO+1];
    end
  end

  // Candidates
  ty_kvc_cand u_cand (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_walk_valid (walk_valid),
      .i_walk       (walk),
      .o_walk_pop   (walk_pop),
      .i_wr_valid   (list_wr_valid),
      .i_wr         (list_wr),
      .i_coord_ready(coord_ready),
      .i_coord_busy (coord_busy),
      .o_coord_en   (coord_en),
      .o_coord_row  (coord_row),
      .i_coord_data (coord_data),
      .o_cand_valid (o_cand_valid),
      .i_cand_ready (i_cand_ready),
      .o_cand       (o_cand)
  );

  // Selections, kept from the K gather until the V gather. The store holds
  // no offsets, so that its 11 entries stay in flops.
  gather_job_t sel_job;
  kept_job_t   store_in;
  kept_job_t   store_out;
  gather_job_t kept_job;
  logic        k_job_ready;
  logic        v_job_ready;
  logic        store_room;
  logic        store_valid;

  always_comb begin
    sel_job.qidx  = i_sel.qidx;
    sel_job.n_sel = i_sel.n_sel;
    for (int j = 0; j < MAX_K; j++) begin
      sel_job.ent[j].slot = i_sel.sel[j].slot;
      sel_job.ent[j].pos  = i_sel.sel[j].pos;
      sel_job.ent[j].off  = i_sel.sel[j].off;
    end
  end

  always_comb begin
    store_in.qidx  = sel_job.qidx;
    store_in.n_sel = sel_job.n_sel;
    kept_job.qidx  = store_out.qidx;
    kept_job.n_sel = store_out.n_sel;
    for (int j = 0; j < MAX_K; j++) begin
      store_in.ent[j].slot = sel_job.ent[j].slot;
      store_in.ent[j].pos  = sel_job.ent[j].pos;
      kept_job.ent[j].slot = store_out.ent[j].slot;
      kept_job.ent[j].pos  = store_out.ent[j].pos;
      kept_job.ent[j].off  = '0;
    end
  end

  assign o_sel_ready  = k_job_ready && store_room;
  assign o_vreq_ready = v_job_ready && store_valid;

  ty_fifo #(
      .DATA_W($bits(kept_job_t)),
      .DEPTH (SEL_STORE_DEPTH)
  ) u_sel_store (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(i_sel_valid && o_sel_ready),
      .o_ready(store_room),
      .i_data(store_in),
      .o_valid(store_valid),
      .i_ready(i_vreq_valid && o_vreq_ready),
      .o_data(store_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()  // occupancy is not needed
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ty_kvc_gather u_k_gather (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_job_valid (i_sel_valid && store_room),
      .o_job_ready (k_job_ready),
      .i_job       (sel_job),
      .i_kv_ready  (kv_ready),
      .i_bank_busy (k_busy),
      .o_rd_en     (k_en),
      .o_rd_row    (k_row),
      .i_rd_data   (k_data),
      .o_beat_valid(o_k_valid),
      .i_beat_ready(i_k_ready),
      .o_beat      (o_k),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_done      (),                           // only the V pass retires queries
      /* verilator lint_on PINCONNECTEMPTY */
      .o_starved   (k_starved)
  );

  ty_kvc_gather u_v_gather (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_job_valid (i_vreq_valid && store_valid),
      .o_job_ready (v_job_ready),
      .i_job       (kept_job),
      .i_kv_ready  (kv_ready),
      .i_bank_busy (v_busy),
      .o_rd_en     (v_en),
      .o_rd_row    (v_row),
      .i_rd_data   (v_data),
      .o_beat_valid(o_v_valid),
      .i_beat_ready(i_v_ready),
      .o_beat      (o_v),
      .o_done      (v_done),
      .o_starved   (v_starved)
  );

`ifndef SYNTHESIS
  a_exp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    !clear && i_exp_valid && !o_exp_ready |=> i_exp_valid && $stable(
      i_exp
  ));
  a_sel_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    !clear && i_sel_valid && !o_sel_ready |=> i_sel_valid && $stable(
      i_sel
  ));
  a_vreq_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    i_vreq_valid && o_vreq_ready |-> i_vreq_qidx == kept_job.qidx);
  a_fill_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    !clear && o_fill_req_valid && !i_fill_req_ready |=> o_fill_req_valid && $stable(
      o_fill_req
  ));
  // The proof by hierarchy takes the store's read past its last entry as don't care, which holds
  // only while both indices stay inside the 11 entries
  a_sel_store_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(u_sel_store.rd_ptr_r) < SEL_STORE_DEPTH && int'(u_sel_store.wr_ptr_r) < SEL_STORE_DEPTH);
  // Valid outputs come from reset flops and are not gated, so they are low only from the first
  // edge in reset on. The readies may be high in reset.
  a_valid_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_fill_req_valid && !o_cand_valid && !o_k_valid
    && !o_v_valid);

  // Only reads abandoned by a flush may return to an idle fill tracker
  logic flushed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) flushed_r <= 1'b0;
    else if (i_flush) flushed_r <= 1'b1;
  end

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    i_fill_beat_valid |-> u_fill.busy_r[i_fill_beat.sub_id] || flushed_r);
`endif

endmodule
