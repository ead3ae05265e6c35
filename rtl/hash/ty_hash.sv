// Voxel hash table

module ty_hash
  import ty_pta_pkg::*;
  import ty_hash_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_flush,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the edge, the query count and the page pool are used here
    input job_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     i_clear,
    input logic     i_attn_start,

    // Build requests
    input  logic                    i_req_valid,
    output logic                    o_req_ready,
    input  hash_req_t               i_req,
    output logic                    o_rsp_valid,
    input  logic                    i_rsp_ready,
    output logic      [COUNT_W-1:0] o_rsp_data,
    output logic                    o_full,

    // Allocation walk
    input  logic                   i_walk_start,
    output logic                   o_walk_done,
    output logic [       PAGE_W:0] o_walk_pages,
    output logic                   o_walk_overflow,
    output logic [OCCUPANCY_W-1:0] o_occupancy,
    output logic [            4:0] o_stash_high,

    // Attention expansion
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

    // Events
    output logic o_evt_capped,
    output logic o_evt_stall
);

  // Bucket memories
  logic      [RAMS-1:0] ram_en;
  logic      [RAMS-1:0] ram_we;
  ram_addr_t [RAMS-1:0] ram_addr;
  bucket_t   [RAMS-1:0] ram_wdata;
  bucket_t   [RAMS-1:0] ram_rdata;

  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    ty_ram_sp #(
        .DATA_W($bits(bucket_t)),
        .DEPTH (RAM_ROWS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[r]),
        .i_we   (ram_we[r]),
        .i_addr (ram_addr[r]),
        .i_wdata(ram_wdata[r]),
        .o_rdata(ram_rdata[r])
    );
  end

  // Buckets written since the last clear; an unmarked bucket reads as empty
  logic        [HASH_BUCKETS-1:0] written_r;
  logic                           mark_valid;
  bucket_idx_t                    mark_bucket;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      written_r <= '0;
    end else if (mark_valid) begin
      written_r[mark_bucket] <= 1'b1;
    end
  end

  // Stash
  hash_entry_t [ HASH_STASH-1:0] stash;
  logic        [STASH_CNT_W-1:0] stash_used;
  logic                          ins_stash_we;
  logic        [    STASH_W-1:0] ins_stash_idx;
  hash_entry_t                   ins_stash_wdata;
  logic                          ins_stash_alloc;
  logic                          walk_stash_we;
  logic        [    STASH_W-1:0] walk_stash_idx;
  page_t                         walk_stash_base;

  ty_hash_stash u_stash (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_we      (ins_stash_we),
      .i_idx     (ins_stash_idx),
      .i_wdata   (ins_stash_wdata),
      .i_alloc   (ins_stash_alloc),
      .i_base_we (walk_stash_we),
      .i_base_idx(walk_stash_idx),
      .i_base    (walk_stash_base),
      .o_entries (stash),
      .o_used    (stash_used)
  );

  // Insert and placement lookups
  logic      [RAMS-1:0] ins_en;
  logic      [RAMS-1:0] ins_we;
  ram_addr_t [RAMS-1:0] ins_addr;
  bucket_t   [RAMS-1:0] ins_wdata;
  logic                 ins_idle;
  logic                 new_voxel;

  ty_hash_insert u_insert (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_clear      (i_clear),
      .i_req_valid  (i_req_valid),
      .o_req_ready  (o_req_ready),
      .i_req        (i_req),
      .o_rsp_valid  (o_rsp_valid),
      .i_rsp_ready  (i_rsp_ready),
      .o_rsp_data   (o_rsp_data),
      .o_full       (o_full),
      .o_evt_stall  (o_evt_stall),
      .o_idle       (ins_idle),
      .o_ram_en     (ins_en),
      .o_ram_we     (ins_we),
      .o_ram_addr   (ins_addr),
      .o_ram_wdata  (ins_wdata),
      .i_ram_rdata  (ram_rdata),
      .i_written    (written_r),
      .o_mark_valid (mark_valid),
      .o_mark_bucket(mark_bucket),
      .i_stash      (stash),
      .i_stash_used (stash_used),
      .o_stash_we   (ins_stash_we),
      .o_stash_idx  (ins_stash_idx),
      .o_stash_wdata(ins_stash_wdata),
      .o_stash_alloc(ins_stash_alloc),
      .o_new_voxel  (new_voxel)
  );

  // Allocation walk
  logic      [RAMS-1:0] walk_en;
  logic      [RAMS-1:0] walk_we;
  ram_addr_t [RAMS-1:0] walk_addr;
  bucket_t   [RAMS-1:0] walk_wdata;
  logic                 walk_busy;

  ty_hash_walk u_walk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_clear        (i_clear),
      .i_pool_pages   (i_cfg.pool_pages),
      .i_walk_start   (i_walk_start),
      .i_idle         (ins_idle),
      .o_walk_done    (o_walk_done),
      .o_walk_pages   (o_walk_pages),
      .o_walk_overflow(o_walk_overflow),
      .o_busy         (walk_busy),
      .o_ram_en       (walk_en),
      .o_ram_we       (walk_we),
      .o_ram_addr     (walk_addr),
      .o_ram_wdata    (walk_wdata),
      .i_ram_rdata    (ram_rdata),
      .i_written      (written_r),
      .i_stash        (stash),
      .o_stash_we     (walk_stash_we),
      .o_stash_idx    (walk_stash_idx),
      .o_stash_base   (walk_stash_base)
  );

  // Attention expansion
  logic      [RAMS-1:0] exp_en;
  ram_addr_t [RAMS-1:0] exp_addr;

  ty_hash_expand u_expand (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_attn_start (i_attn_start),
      .i_edge_exp   (i_cfg.edge_exp),
      .i_query_count(i_cfg.count),
      .i_query_valid(i_query_valid),
      .o_query_ready(o_query_ready),
      .i_query      (i_query),
      .o_exp_valid  (o_exp_valid),
      .i_exp_ready  (i_exp_ready),
      .o_exp        (o_exp),
      .o_page_valid (o_page_valid),
      .i_page_ready (i_page_ready),
      .o_page       (o_page),
      .i_dist_done  (i_dist_done),
      .o_evt_capped (o_evt_capped),
      .o_ram_en     (exp_en),
      .o_ram_addr   (exp_addr),
      .i_ram_rdata  (ram_rdata),
      .i_written    (written_r),
      .i_stash      (stash)
  );

  // Memory port: the three users never meet on one memory
  always_comb begin
    for (int r = 0; r < RAMS; r++) begin
      ram_en[r]    = ins_en[r] || walk_en[r] || exp_en[r];
      ram_we[r]    = ins_we[r] || walk_we[r];
      ram_addr[r]  = ins_addr[r] | walk_addr[r] | exp_addr[r];
      ram_wdata[r] = ins_wdata[r] | walk_wdata[r];
    end
  end

  // Voxel count
  logic [OCCUPANCY_W-1:0] occupancy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      occupancy_r <= '0;
    end else if (new_voxel) begin
      occupancy_r <= occupancy_r + 1'b1;
    end
  end

  assign o_occupancy  = occupancy_r;
  assign o_stash_high = stash_used;

`ifndef SYNTHESIS
  for (genvar r = 0; r < RAMS; r++) begin : g_port_assert
    a_one_user :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {ins_en[r], walk_en[r], exp_en[r]}
    ));
  end

  a_walk_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_busy |-> !i_req_valid);

  a_rsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_clear)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp_data
  ));
`endif

endmodule
