// Tychy-PTA top level

module ty_pta_top
  import ty_pta_pkg::*;
#(
  parameter bit          BIAS_EN = 1'b1,
  parameter bit          RADIUS_EN = 1'b1,
  parameter int unsigned AXI_ADDR_W = ty_pta_pkg::AXI_ADDR_W,
  parameter int unsigned AXI_ID_W = ty_pta_pkg::AXI_ID_W
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,

  // Register port
  input  logic                              i_s_axil_awvalid,
  output logic                              o_s_axil_awready,
  input  logic [LITE_ADDR_W-1:0]            i_s_axil_awaddr,
  input  logic [2:0]                        i_s_axil_awprot,
  input  logic                              i_s_axil_wvalid,
  output logic                              o_s_axil_wready,
  input  logic [LITE_DATA_W-1:0]            i_s_axil_wdata,
  input  logic [LITE_DATA_W/8-1:0]          i_s_axil_wstrb,
  output logic                              o_s_axil_bvalid,
  input  logic                              i_s_axil_bready,
  output logic [1:0]                        o_s_axil_bresp,
  input  logic                              i_s_axil_arvalid,
  output logic                              o_s_axil_arready,
  input  logic [LITE_ADDR_W-1:0]            i_s_axil_araddr,
  input  logic [2:0]                        i_s_axil_arprot,
  output logic                              o_s_axil_rvalid,
  input  logic                              i_s_axil_rready,
  output logic [LITE_DATA_W-1:0]            o_s_axil_rdata,
  output logic [1:0]                        o_s_axil_rresp,

  // Memory master
  output logic                              o_m_axi_awvalid,
  input  logic                              i_m_axi_awready,
  output logic [AXI_ID_W-1:0]               o_m_axi_awid,
  output logic [AXI_ADDR_W-1:0]             o_m_axi_awaddr,
  output logic [7:0]                        o_m_axi_awlen,
  output logic [2:0]                        o_m_axi_awsize,
  output logic [1:0]                        o_m_axi_awburst,
  output logic                              o_m_axi_wvalid,
  input  logic                              i_m_axi_wready,
  output logic [AXI_DATA_W-1:0]             o_m_axi_wdata,
  output logic [AXI_STRB_W-1:0]             o_m_axi_wstrb,
  output logic                              o_m_axi_wlast,
  input  logic                              i_m_axi_bvalid,
  output logic                              o_m_axi_bready,
  input  logic [AXI_ID_W-1:0]               i_m_axi_bid,
  input  logic [1:0]                        i_m_axi_bresp,
  output logic                              o_m_axi_arvalid,
  input  logic                              i_m_axi_arready,
  output logic [AXI_ID_W-1:0]               o_m_axi_arid,
  output logic [AXI_ADDR_W-1:0]             o_m_axi_araddr,
  output logic [7:0]                        o_m_axi_arlen,
  output logic [2:0]                        o_m_axi_arsize,
  output logic [1:0]                        o_m_axi_arburst,
  input  logic                              i_m_axi_rvalid,
  output logic                              o_m_axi_rready,
  input  logic [AXI_ID_W-1:0]               i_m_axi_rid,
  input  logic [AXI_DATA_W-1:0]             i_m_axi_rdata,
  input  logic [1:0]                        i_m_axi_rresp,
  input  logic                              i_m_axi_rlast,

  output logic                              o_irq
);

  // Control and status
  ring_ctrl_t ring_ctrl;
  ring_stat_t ring_stat;
  job_cfg_t   job_cfg;
  perf_evt_t  perf_evt;
  logic       build_start;
  logic       attn_start;
  logic       flush;

  logic [OCCUPANCY_W-1:0] occupancy;
  logic [4:0]             stash_high;

  // Read clients
  logic     [RD_CLIENTS-1:0] rd_req_valid;
  logic     [RD_CLIENTS-1:0] rd_req_ready;
  rd_req_t  [RD_CLIENTS-1:0] rd_req;
  logic     [RD_CLIENTS-1:0] rd_beat_valid;
  rd_beat_t                  rd_beat;
  logic                      rd_idle;
  logic                      rd_err;

  // Write clients
  logic     [WR_CLIENTS-1:0] wr_req_valid;
  logic     [WR_CLIENTS-1:0] wr_req_ready;
  wr_req_t  [WR_CLIENTS-1:0] wr_req;
  logic     [WR_CLIENTS-1:0] wr_beat_valid;
  logic     [WR_CLIENTS-1:0] wr_beat_ready;
  wr_beat_t [WR_CLIENTS-1:0] wr_beat;
  logic     [WR_CLIENTS-1:0] wr_done;
  logic     [WR_CLIENTS-1:0] wr_done_err;
  logic     [WR_CLIENTS-1:0] wr_pending;
  logic                      wr_idle;
  logic                      wr_err;

  // Build to hash
  logic                    hash_clear;
  logic                    hash_req_valid;
  logic                    hash_req_ready;
  hash_req_t               hash_req;
  logic                    hash_rsp_valid;
  logic                    hash_rsp_ready;
  logic [COUNT_W-1:0]      hash_rsp_data;
  logic                    hash_full;
  logic                    walk_start;
  logic                    walk_done;
  logic [PAGE_W:0]         walk_pages;
  logic                    walk_overflow;
  logic                    build_done;
  logic                    build_err_valid;
  error_e                  build_err_code;

  // Attention stream
  logic       query_valid;
  logic       query_ready;
  query_t     query;
  logic       qrow_valid;
  logic       qrow_ready;
  qrow_t      qrow;
  logic       exp_valid;
  logic       exp_ready;
  exp_query_t exp_query;
  logic       page_valid;
  logic       page_ready;
  page_pair_t page_pair;
  logic       cand_valid;
  logic       cand_ready;
  cand_blk_t  cand_blk;
  logic       dist_valid;
  logic       dist_ready;
  dist_blk_t  dist_blk;
  logic       dist_query_done;
  logic       sel_valid;
  logic       sel_ready;
  sel_t       sel;
  logic       meta_valid;
  logic       meta_ready;
  rec_meta_t  meta;
  logic       k_valid;
  logic       k_ready;
  kv_beat_t   k_beat;
  logic       vreq_valid;
  logic       vreq_ready;
  query_idx_t vreq_qidx;
  logic       v_valid;
  logic       v_ready;
  kv_beat_t   v_beat;
  logic       res_valid;
  logic       res_ready;
  attn_res_t  res;
  logic       attn_done;
  logic       attn_err_valid;

  // Registers
  ty_regs #(
    .BIAS_EN  (BIAS_EN),
    .RADIUS_EN(RADIUS_EN)
  ) u_regs (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_s_axil_awvalid(i_s_axil_awvalid),
    .o_s_axil_awready(o_s_axil_awready),
    .i_s_axil_awaddr (i_s_axil_awaddr),
    .i_s_axil_wvalid (i_s_axil_wvalid),
    .o_s_axil_wready (o_s_axil_wready),
    .i_s_axil_wdata  (i_s_axil_wdata),
    .i_s_axil_wstrb  (i_s_axil_wstrb),
    .o_s_axil_bvalid (o_s_axil_bvalid),
    .i_s_axil_bready (i_s_axil_bready),
    .o_s_axil_bresp  (o_s_axil_bresp),
    .i_s_axil_arvalid(i_s_axil_arvalid),
    .o_s_axil_arready(o_s_axil_arready),
    .i_s_axil_araddr (i_s_axil_araddr),
    .o_s_axil_rvalid (o_s_axil_rvalid),
    .i_s_axil_rready (i_s_axil_rready),
    .o_s_axil_rdata  (o_s_axil_rdata),
    .o_s_axil_rresp  (o_s_axil_rresp),
    .o_ctrl          (ring_ctrl),
    .i_stat          (ring_stat),
    .i_evt           (perf_evt),
    .i_occupancy     (occupancy),
    .i_stash_high    (stash_high),
    .o_irq           (o_irq)
  );

  // Command processor
  ty_cmd #(
    .BIAS_EN  (BIAS_EN),
    .RADIUS_EN(RADIUS_EN)
  ) u_cmd (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_ctrl           (ring_ctrl),
    .o_stat           (ring_stat),
    .o_rd_req_valid   (rd_req_valid[RD_CMD]),
    .i_rd_req_ready   (rd_req_ready[RD_CMD]),
    .o_rd_req         (rd_req[RD_CMD]),
    .i_rd_beat_valid  (rd_beat_valid[RD_CMD]),
    .i_rd_beat        (rd_beat),
    .o_wr_req_valid   (wr_req_valid[WR_STATUS]),
    .i_wr_req_ready   (wr_req_ready[WR_STATUS]),
    .o_wr_req         (wr_req[WR_STATUS]),
    .o_wr_beat_valid  (wr_beat_valid[WR_STATUS]),
    .i_wr_beat_ready  (wr_beat_ready[WR_STATUS]),
    .o_wr_beat        (wr_beat[WR_STATUS]),
    .i_wr_done        (wr_done[WR_STATUS]),
    .i_wr_done_err    (wr_done_err[WR_STATUS]),
    .o_cfg            (job_cfg),
    .o_build_start    (build_start),
    .o_attn_start     (attn_start),
    .o_flush          (flush),
    .i_build_done     (build_done),
    .i_build_err_valid(build_err_valid),
    .i_build_err_code (build_err_code),
    .i_build_voxels   (occupancy),
    .i_build_pages    (walk_pages),
    .i_attn_done      (attn_done),
    .i_attn_err_valid (attn_err_valid),
    .i_rd_idle        (rd_idle),
    .i_wr_idle        (wr_idle),
    .i_rd_err         (rd_err),
    .i_wr_err         (wr_err),
    .i_evt            (perf_evt)
  );

  // Memory master
  ty_axi_rd u_axi_rd (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flush        (flush),
    .i_req_valid    (rd_req_valid),
    .o_req_ready    (rd_req_ready),
    .i_req          (rd_req),
    .o_beat_valid   (rd_beat_valid),
    .o_beat         (rd_beat),
    .o_idle         (rd_idle),
    .o_err          (rd_err),
    .o_m_axi_arvalid(o_m_axi_arvalid),
    .i_m_axi_arready(i_m_axi_arready),
    .o_m_axi_arid   (o_m_axi_arid),
    .o_m_axi_araddr (o_m_axi_araddr),
    .o_m_axi_arlen  (o_m_axi_arlen),
    .o_m_axi_arsize (o_m_axi_arsize),
    .o_m_axi_arburst(o_m_axi_arburst),
    .i_m_axi_rvalid (i_m_axi_rvalid),
    .o_m_axi_rready (o_m_axi_rready),
    .i_m_axi_rid    (i_m_axi_rid),
    .i_m_axi_rdata  (i_m_axi_rdata),
    .i_m_axi_rresp  (i_m_axi_rresp),
    .i_m_axi_rlast  (i_m_axi_rlast)
  );

  ty_axi_wr u_axi_wr (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flush        (flush),
    .i_req_valid    (wr_req_valid),
    .o_req_ready    (wr_req_ready),
    .i_req          (wr_req),
    .i_beat_valid   (wr_beat_valid),
    .o_beat_ready   (wr_beat_ready),
    .i_beat         (wr_beat),
    .o_done         (wr_done),
    .o_done_err     (wr_done_err),
    .o_pending      (wr_pending),
    .o_idle         (wr_idle),
    .o_err          (wr_err),
    .o_m_axi_awvalid(o_m_axi_awvalid),
    .i_m_axi_awready(i_m_axi_awready),
    .o_m_axi_awid   (o_m_axi_awid),
    .o_m_axi_awaddr (o_m_axi_awaddr),
    .o_m_axi_awlen  (o_m_axi_awlen),
    .o_m_axi_awsize (o_m_axi_awsize),
    .o_m_axi_awburst(o_m_axi_awburst),
    .o_m_axi_wvalid (o_m_axi_wvalid),
    .i_m_axi_wready (i_m_axi_wready),
    .o_m_axi_wdata  (o_m_axi_wdata),
    .o_m_axi_wstrb  (o_m_axi_wstrb),
    .o_m_axi_wlast  (o_m_axi_wlast),
    .i_m_axi_bvalid (i_m_axi_bvalid),
    .o_m_axi_bready (o_m_axi_bready),
    .i_m_axi_bid    (i_m_axi_bid),
    .i_m_axi_bresp  (i_m_axi_bresp)
  );

  // Build job
  ty_build u_build (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_flush          (flush),
    .i_start          (build_start),
    .i_cfg            (job_cfg),
    .o_done           (build_done),
    .o_err_valid      (build_err_valid),
    .o_err_code       (build_err_code),
    .o_pt_req_valid   (rd_req_valid[RD_POINTS]),
    .i_pt_req_ready   (rd_req_ready[RD_POINTS]),
    .o_pt_req         (rd_req[RD_POINTS]),
    .i_pt_beat_valid  (rd_beat_valid[RD_POINTS]),
    .i_pt_beat        (rd_beat),
    .o_rk_req_valid   (rd_req_valid[RD_RANKS]),
    .i_rk_req_ready   (rd_req_ready[RD_RANKS]),
    .o_rk_req         (rd_req[RD_RANKS]),
    .i_rk_beat_valid  (rd_beat_valid[RD_RANKS]),
    .i_rk_beat        (rd_beat),
    .o_slot_req_valid (wr_req_valid[WR_SLOT]),
    .i_slot_req_ready (wr_req_ready[WR_SLOT]),
    .o_slot_req       (wr_req[WR_SLOT]),
    .o_slot_beat_valid(wr_beat_valid[WR_SLOT]),
    .i_slot_beat_ready(wr_beat_ready[WR_SLOT]),
    .o_slot_beat      (wr_beat[WR_SLOT]),
    .i_slot_pending   (wr_pending[WR_SLOT]),
    .o_crd_req_valid  (wr_req_valid[WR_COORD]),
    .i_crd_req_ready  (wr_req_ready[WR_COORD]),
    .o_crd_req        (wr_req[WR_COORD]),
    .o_crd_beat_valid (wr_beat_valid[WR_COORD]),
    .i_crd_beat_ready (wr_beat_ready[WR_COORD]),
    .o_crd_beat       (wr_beat[WR_COORD]),
    .o_hash_clear     (hash_clear),
    .o_hash_req_valid (hash_req_valid),
    .i_hash_req_ready (hash_req_ready),
    .o_hash_req       (hash_req),
    .i_hash_rsp_valid (hash_rsp_valid),
    .o_hash_rsp_ready (hash_rsp_ready),
    .i_hash_rsp_data  (hash_rsp_data),
    .i_hash_full      (hash_full),
    .o_walk_start     (walk_start),
    .i_walk_done      (walk_done),
    .i_walk_overflow  (walk_overflow)
  );

  // Voxel hash table and neighbor expansion
  ty_hash u_hash (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_flush         (flush),
    .i_cfg           (job_cfg),
    .i_clear         (hash_clear),
    .i_attn_start    (attn_start),
    .i_req_valid     (hash_req_valid),
    .o_req_ready     (hash_req_ready),
    .i_req           (hash_req),
    .o_rsp_valid     (hash_rsp_valid),
    .i_rsp_ready     (hash_rsp_ready),
    .o_rsp_data      (hash_rsp_data),
    .o_full          (hash_full),
    .i_walk_start    (walk_start),
    .o_walk_done     (walk_done),
    .o_walk_pages    (walk_pages),
    .o_walk_overflow (walk_overflow),
    .o_occupancy     (occupancy),
    .o_stash_high    (stash_high),
    .i_query_valid   (query_valid),
    .o_query_ready   (query_ready),
    .i_query         (query),
    .o_exp_valid     (exp_valid),
    .i_exp_ready     (exp_ready),
    .o_exp           (exp_query),
    .o_page_valid    (page_valid),
    .i_page_ready    (page_ready),
    .o_page          (page_pair),
    .i_dist_done     (dist_query_done),
    .o_evt_capped    (perf_evt.capped),
    .o_evt_stall     (perf_evt.insert_stall)
  );

  // Query streams
  ty_qry u_qry (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flush        (flush),
    .i_start        (attn_start),
    .i_cfg          (job_cfg),
    .o_qp_req_valid (rd_req_valid[RD_QUERY]),
    .i_qp_req_ready (rd_req_ready[RD_QUERY]),
    .o_qp_req       (rd_req[RD_QUERY]),
    .i_qp_beat_valid(rd_beat_valid[RD_QUERY]),
    .i_qp_beat      (rd_beat),
    .o_qr_req_valid (rd_req_valid[RD_QROW]),
    .i_qr_req_ready (rd_req_ready[RD_QROW]),
    .o_qr_req       (rd_req[RD_QROW]),
    .i_qr_beat_valid(rd_beat_valid[RD_QROW]),
    .i_qr_beat      (rd_beat),
    .o_query_valid  (query_valid),
    .i_query_ready  (query_ready),
    .o_query        (query),
    .o_qrow_valid   (qrow_valid),
    .i_qrow_ready   (qrow_ready),
    .o_qrow         (qrow)
  );

  // Paged KV cache
  ty_kvc u_kvc (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_flush          (flush),
    .i_start          (attn_start),
    .i_cfg            (job_cfg),
    .i_exp_valid      (exp_valid),
    .o_exp_ready      (exp_ready),
    .i_exp            (exp_query),
    .i_page_valid     (page_valid),
    .o_page_ready     (page_ready),
    .i_page           (page_pair),
    .o_fill_req_valid (rd_req_valid[RD_FILL]),
    .i_fill_req_ready (rd_req_ready[RD_FILL]),
    .o_fill_req       (rd_req[RD_FILL]),
    .i_fill_beat_valid(rd_beat_valid[RD_FILL]),
    .i_fill_beat      (rd_beat),
    .o_cand_valid     (cand_valid),
    .i_cand_ready     (cand_ready),
    .o_cand           (cand_blk),
    .i_sel_valid      (sel_valid),
    .o_sel_ready      (sel_ready),
    .i_sel            (sel),
    .o_k_valid        (k_valid),
    .i_k_ready        (k_ready),
    .o_k              (k_beat),
    .i_vreq_valid     (vreq_valid),
    .o_vreq_ready     (vreq_ready),
    .i_vreq_qidx      (vreq_qidx),
    .o_v_valid        (v_valid),
    .i_v_ready        (v_ready),
    .o_v              (v_beat),
    .o_evt_page_fetch (perf_evt.page_fetch),
    .o_evt_coord_fetch(perf_evt.coord_fetch)
  );

  // Distance lanes
  ty_dist #(
    .RADIUS_EN(RADIUS_EN)
  ) u_dist (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (flush),
    .i_cfg       (job_cfg),
    .i_cand_valid(cand_valid),
    .o_cand_ready(cand_ready),
    .i_cand      (cand_blk),
    .o_dist_valid(dist_valid),
    .i_dist_ready(dist_ready),
    .o_dist      (dist_blk),
    .o_query_done(dist_query_done)
  );

  // Top-k selector
  ty_topk u_topk (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (flush),
    .i_cfg       (job_cfg),
    .i_dist_valid(dist_valid),
    .o_dist_ready(dist_ready),
    .i_dist      (dist_blk),
    .o_sel_valid (sel_valid),
    .i_sel_ready (sel_ready),
    .o_sel       (sel),
    .o_meta_valid(meta_valid),
    .i_meta_ready(meta_ready),
    .o_meta      (meta)
  );

  // Attention datapath
  ty_attn #(
    .BIAS_EN(BIAS_EN)
  ) u_attn (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_flush          (flush),
    .i_start          (attn_start),
    .i_cfg            (job_cfg),
    .o_bias_req_valid (rd_req_valid[RD_BIAS]),
    .i_bias_req_ready (rd_req_ready[RD_BIAS]),
    .o_bias_req       (rd_req[RD_BIAS]),
    .i_bias_beat_valid(rd_beat_valid[RD_BIAS]),
    .i_bias_beat      (rd_beat),
    .o_err_valid      (attn_err_valid),
    .i_qrow_valid     (qrow_valid),
    .o_qrow_ready     (qrow_ready),
    .i_qrow           (qrow),
    .i_k_valid        (k_valid),
    .o_k_ready        (k_ready),
    .i_k              (k_beat),
    .o_vreq_valid     (vreq_valid),
    .i_vreq_ready     (vreq_ready),
    .o_vreq_qidx      (vreq_qidx),
    .i_v_valid        (v_valid),
    .o_v_ready        (v_ready),
    .i_v              (v_beat),
    .o_res_valid      (res_valid),
    .i_res_ready      (res_ready),
    .o_res            (res),
    .o_evt_mac_busy   (perf_evt.mac_busy)
  );

  // Output writer
  ty_out u_out (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flush        (flush),
    .i_start        (attn_start),
    .i_cfg          (job_cfg),
    .i_meta_valid   (meta_valid),
    .o_meta_ready   (meta_ready),
    .i_meta         (meta),
    .i_res_valid    (res_valid),
    .o_res_ready    (res_ready),
    .i_res          (res),
    .o_wr_req_valid (wr_req_valid[WR_OUT]),
    .i_wr_req_ready (wr_req_ready[WR_OUT]),
    .o_wr_req       (wr_req[WR_OUT]),
    .o_wr_beat_valid(wr_beat_valid[WR_OUT]),
    .i_wr_beat_ready(wr_beat_ready[WR_OUT]),
    .o_wr_beat      (wr_beat[WR_OUT]),
    .i_wr_done      (wr_done[WR_OUT]),
    .o_done         (attn_done),
    .o_evt_query    (perf_evt.query_done)
  );

  // Parameter checks
  if (AXI_ADDR_W != ty_pta_pkg::AXI_ADDR_W || AXI_ID_W != ty_pta_pkg::AXI_ID_W) begin : g_bad_axi
    $error("AXI_ADDR_W and AXI_ID_W are fixed by ty_pta_pkg");
  end

endmodule
