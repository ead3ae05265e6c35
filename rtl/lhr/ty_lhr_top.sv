// Tychy-LHR top level

module ty_lhr_top
  import ty_lhr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Event port
    input  logic                  i_evt_valid,
    output logic                  o_evt_ready,
    input  logic [           1:0] i_evt_kind,
    input  logic [EVT_DATA_W-1:0] i_evt_data,

    // Register port
    input  logic                     i_s_axil_awvalid,
    output logic                     o_s_axil_awready,
    input  logic [  LITE_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic [              2:0] i_s_axil_awprot,
    input  logic                     i_s_axil_wvalid,
    output logic                     o_s_axil_wready,
    input  logic [  LITE_DATA_W-1:0] i_s_axil_wdata,
    input  logic [LITE_DATA_W/8-1:0] i_s_axil_wstrb,
    output logic                     o_s_axil_bvalid,
    input  logic                     i_s_axil_bready,
    output logic [              1:0] o_s_axil_bresp,
    input  logic                     i_s_axil_arvalid,
    output logic                     o_s_axil_arready,
    input  logic [  LITE_ADDR_W-1:0] i_s_axil_araddr,
    input  logic [              2:0] i_s_axil_arprot,
    output logic                     o_s_axil_rvalid,
    input  logic                     i_s_axil_rready,
    output logic [  LITE_DATA_W-1:0] o_s_axil_rdata,
    output logic [              1:0] o_s_axil_rresp,

    // Memory master, write channels only
    output logic                  o_m_axi_awvalid,
    input  logic                  i_m_axi_awready,
    output logic [  AXI_ID_W-1:0] o_m_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic [           2:0] o_m_axi_awsize,
    output logic [           1:0] o_m_axi_awburst,
    output logic                  o_m_axi_wvalid,
    input  logic                  i_m_axi_wready,
    output logic [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                  o_m_axi_wlast,
    input  logic                  i_m_axi_bvalid,
    output logic                  o_m_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [           1:0] i_m_axi_bresp,

    output logic o_irq
);

  localparam int unsigned BUF_W = $clog2(BUFFERS);

  // Control and status
  cfg_t                                          cfg;
  logic                                          enable;
  logic                                          start;
  logic                                          stop;
  logic                                          halted;
  logic      [RING_INDEX_W-1:0]                  rd_index;
  logic                                          clearing;
  logic                                          busy;
  cnt_evt_t                                      cnt;
  cnt_evt_t                                      ingest_cnt;
  cnt_evt_t                                      range_cnt;
  cnt_evt_t                                      wr_cnt;
  wr_stat_t                                      wr_stat;
  logic                                          ingest_busy;
  logic      [       LANES-1:0]                  peak_busy;
  logic                                          range_busy;

  // Ingest to histogram
  logic      [       LANES-1:0]                  inc_valid;
  logic      [       BUF_W-1:0]                  inc_buf;
  logic      [       LANES-1:0][ LANE_BIN_W-1:0] inc_bin;
  logic                                          accum_start;
  logic      [       BUF_W-1:0]                  accum_buf;
  logic      [     BUFFERS-1:0]                  accum_idle;
  logic      [     BUFFERS-1:0][   CHANNELS-1:0] sat;
  logic                                          clear_start;
  logic                                          hist_clearing;
  logic                                          pass_start;
  logic      [       BUF_W-1:0]                  pass_buf;
  logic                                          pass_abort;
  logic                                          pass_done;

  // Column metadata, taken by every peak lane and ranging together
  logic                                          meta_valid;
  logic                                          meta_ready;
  col_meta_t                                     meta;
  logic      [       LANES-1:0]                  peak_meta_ready;
  logic                                          range_meta_ready;

  // Histogram words, returns and records
  logic      [       LANES-1:0]                  word_valid;
  logic      [       LANES-1:0]                  word_ready;
  logic      [       LANES-1:0][HIST_WORD_W-1:0] word;
  logic      [       LANES-1:0]                  ret_valid;
  logic      [       LANES-1:0]                  ret_ready;
  ret_t      [       LANES-1:0]                  ret;
  logic                                          rec_valid;
  logic                                          rec_ready;
  rec_t                                          rec;

  // Registers
  ty_lhr_regs u_regs (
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
      .o_cfg           (cfg),
      .o_enable        (enable),
      .o_start         (start),
      .o_stop          (stop),
      .o_halted        (halted),
      .o_rd_index      (rd_index),
      .i_clearing      (clearing),
      .i_busy          (busy),
      .i_cnt           (cnt),
      .i_wr_stat       (wr_stat),
      .o_irq           (o_irq)
  );

  // Each unit drives only its own counter fields and leaves the rest zero
  assign cnt  = ingest_cnt | range_cnt | wr_cnt;
  assign busy = ingest_busy || (|peak_busy) || range_busy;

  // Ingest and column control
  ty_lhr_ingest u_ingest (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_evt_valid  (i_evt_valid),
      .o_evt_ready  (o_evt_ready),
      .i_evt_kind   (i_evt_kind),
      .i_evt_data   (i_evt_data),
      .i_chan_enable(cfg.chan_enable),
      .i_gate_start (cfg.gate_start),
      .i_bin_shift  (cfg.bin_shift),
      .i_enable     (enable),
      .i_start      (start),
      .i_stop       (stop),
      .i_halted     (halted),
      .o_inc_valid  (inc_valid),
      .o_inc_buf    (inc_buf),
      .o_inc_bin    (inc_bin),
      .o_accum_start(accum_start),
      .o_accum_buf  (accum_buf),
      .i_accum_idle (accum_idle),
      .i_sat        (sat),
      .o_clear_start(clear_start),
      .i_clearing   (hist_clearing),
      .o_pass_start (pass_start),
      .o_pass_buf   (pass_buf),
      .o_pass_abort (pass_abort),
      .i_pass_done  (pass_done),
      .o_meta_valid (meta_valid),
      .i_meta_ready (meta_ready),
      .o_meta       (meta),
      .o_cnt        (ingest_cnt),
      .o_clearing   (clearing),
      .o_busy       (ingest_busy)
  );

  // Histogram buffers
  ty_lhr_hist u_hist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_inc_valid  (inc_valid),
      .i_inc_buf    (inc_buf),
      .i_inc_bin    (inc_bin),
      .i_accum_start(accum_start),
      .i_accum_buf  (accum_buf),
      .o_accum_idle (accum_idle),
      .o_sat        (sat),
      .i_clear_start(clear_start),
      .o_clearing   (hist_clearing),
      .i_pass_start (pass_start),
      .i_pass_buf   (pass_buf),
      .i_pass_abort (pass_abort),
      .o_pass_done  (pass_done),
      .o_word_valid (word_valid),
      .i_word_ready (word_ready),
      .o_word       (word)
  );

  // Peak detection, one unit a lane
  assign meta_ready = (&peak_meta_ready) && range_meta_ready;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_peak
    ty_lhr_peak u_peak (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_weight     (cfg.weight),
        .i_thr_k      (cfg.thr_k),
        .i_thr_floor  (cfg.thr_floor),
        .i_num_returns(cfg.num_returns),
        .i_stop       (stop),
        .i_halted     (halted),
        .i_meta_valid (meta_valid && meta_ready),
        .o_meta_ready (peak_meta_ready[lane]),
        .i_total      (meta.total[lane*LANE_CHANNELS+:LANE_CHANNELS]),
        .i_word_valid (word_valid[lane]),
        .o_word_ready (word_ready[lane]),
        .i_word       (word[lane]),
        .o_ret_valid  (ret_valid[lane]),
        .i_ret_ready  (ret_ready[lane]),
        .o_ret        (ret[lane]),
        .o_busy       (peak_busy[lane])
    );
  end

  // Ranging
  ty_lhr_range u_range (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (cfg),
      .i_stop      (stop),
      .i_halted    (halted),
      .i_meta_valid(meta_valid && meta_ready),
      .o_meta_ready(range_meta_ready),
      .i_meta      (meta),
      .i_ret_valid (ret_valid),
      .o_ret_ready (ret_ready),
      .i_ret       (ret),
      .o_rec_valid (rec_valid),
      .i_rec_ready (rec_ready),
      .o_rec       (rec),
      .o_cnt       (range_cnt),
      .o_busy      (range_busy)
  );

  // Ring writer
  ty_lhr_wr u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (start),
      .i_stop         (stop),
      .i_halted       (halted),
      .i_ring_base    (cfg.ring_base),
      .i_ring_size    (cfg.ring_size),
      .i_rd_index     (rd_index),
      .i_rec_valid    (rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec          (rec),
      .o_stat         (wr_stat),
      .o_cnt          (wr_cnt),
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
      .i_m_axi_bresp  (i_m_axi_bresp)
  );

`ifndef SYNTHESIS
  // Sampled reset rather than disable iff, which would see the release edge too early
  a_evt_ready :
  assert property (@(posedge i_clk) i_rst_n |-> o_evt_ready);
  a_counter_owners :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ingest_cnt & range_cnt) == '0 && (ingest_cnt & wr_cnt) == '0 && (range_cnt & wr_cnt) == '0);
`endif

endmodule
