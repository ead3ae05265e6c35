// Tychy-FPS top level

module ty_fps_top
  import ty_fps_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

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

    // Memory master, read channels
    output logic                  o_m_axi_arvalid,
    input  logic                  i_m_axi_arready,
    output logic [  AXI_ID_W-1:0] o_m_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic [           2:0] o_m_axi_arsize,
    output logic [           1:0] o_m_axi_arburst,
    input  logic                  i_m_axi_rvalid,
    output logic                  o_m_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [           1:0] i_m_axi_rresp,
    input  logic                  i_m_axi_rlast,

    // Memory master, write channels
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

  // Job control and status
  job_t                                            job;
  logic                                            start;
  logic                                            abort;
  logic                                            busy;
  phase_e                                          phase;
  logic                                            job_end;
  err_e                                            job_error;
  logic                                            job_aborted;
  result_t                                         result;
  logic                                            stop;
  cnt_evt_t                                        cnt_evt;

  // Unit handshakes with control
  logic                                            rd_start;
  logic                                            rd_idle;
  logic                                            rd_error;
  logic                                            rd_beat;
  logic                                            vox_start;
  logic                                            vox_done;
  logic                                            vox_full;
  logic                                            clearing;
  logic       [        SLOT_W:0]                   voxels;
  logic       [      SLOT_W-1:0]                   start_slot;
  logic                                            vox_stall;
  logic                                            acc_idle;
  logic                                            acc_stall;
  logic                                            finish_start;
  logic                                            finish_done;
  logic                                            smp_start;
  logic       [        SLOT_W:0]                   smp_entries;
  logic       [        SLOT_W:0]                   smp_count;
  logic       [      SLOT_W-1:0]                   smp_first;
  logic                                            smp_done;
  logic                                            smp_idle;
  logic                                            wr_idle;
  logic                                            wr_error;
  logic                                            wr_beat;
  logic       [      SLOT_W-1:0]                   capture_index;

  // Input points
  logic                                            pair_valid;
  logic                                            pair_ready;
  pair_t                                           pair;
  logic                                            vox_in_valid;
  logic                                            vox_in_ready;
  logic                                            load_valid;
  logic                                            load_ready;
  logic                                            sample_mode;

  // Voxel pass to accumulation
  logic                                            vpt_valid;
  logic                                            vpt_ready;
  vox_point_t                                      vpt;

  // Point store ports
  logic                                            acc_rd_en;
  logic       [STORE_BANK_W-1:0]                   acc_rd_bank;
  logic       [ STORE_ROW_W-1:0]                   acc_rd_row;
  logic       [STORE_WORD_W-1:0]                   acc_rdata;
  logic                                            acc_wr_en;
  logic       [STORE_BANK_W-1:0]                   acc_wr_bank;
  logic       [ STORE_ROW_W-1:0]                   acc_wr_row;
  logic       [STORE_WORD_W-1:0]                   acc_wdata;
  logic                                            app_valid;
  logic                                            app_ready;
  append_t                                         app;
  logic                                            fin_app_valid;
  logic                                            fin_app_ready;
  append_t                                         fin_app;
  append_t                                         load_app;
  logic                                            wide_rd_en;
  logic       [ STORE_ROW_W-1:0]                   wide_rd_row;
  logic       [ STORE_BANKS-1:0][STORE_WORD_W-1:0] wide_rdata;
  logic       [ STORE_BANKS-1:0]                   wide_wr_en;
  logic       [ STORE_ROW_W-1:0]                   wide_wr_row;
  logic       [ STORE_BANKS-1:0][STORE_WORD_W-1:0] wide_wdata;
  point_t                                          start_point;

  // Records
  logic                                            vrec_valid;
  logic                                            vrec_ready;
  rec_t                                            vrec;
  logic                                            srec_valid;
  logic                                            srec_ready;
  rec_t                                            srec;

  // Registers
  ty_fps_regs u_regs (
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
      .o_job           (job),
      .o_start         (start),
      .o_abort         (abort),
      .i_busy          (busy),
      .i_phase         (phase),
      .i_clearing      (clearing),
      .i_job_end       (job_end),
      .i_job_error     (job_error),
      .i_job_aborted   (job_aborted),
      .i_result        (result),
      .i_cnt_evt       (cnt_evt),
      .o_irq           (o_irq)
  );

  // Job phases
  ty_fps_ctl u_ctl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (job),
      .i_start        (start),
      .i_abort        (abort),
      .o_busy         (busy),
      .o_phase        (phase),
      .o_job_end      (job_end),
      .o_job_error    (job_error),
      .o_job_aborted  (job_aborted),
      .o_result       (result),
      .o_stop         (stop),
      .o_rd_start     (rd_start),
      .i_rd_idle      (rd_idle),
      .i_rd_error     (rd_error),
      .o_vox_start    (vox_start),
      .i_vox_done     (vox_done),
      .i_vox_full     (vox_full),
      .i_clearing     (clearing),
      .i_voxels       (voxels),
      .i_start_slot   (start_slot),
      .i_acc_idle     (acc_idle),
      .o_finish_start (finish_start),
      .i_finish_done  (finish_done),
      .o_capture_index(capture_index),
      .o_smp_start    (smp_start),
      .o_smp_entries  (smp_entries),
      .o_smp_count    (smp_count),
      .o_smp_first    (smp_first),
      .i_smp_done     (smp_done),
      .i_smp_idle     (smp_idle),
      .i_wr_idle      (wr_idle),
      .i_wr_error     (wr_error)
  );

  // Counter events
  assign cnt_evt.points    = (pair_valid && pair_ready && !stop) ?
                             2'(pair.valid[0]) + 2'(pair.valid[1]) : 2'd0;
  assign cnt_evt.vox_stall = vox_stall;
  assign cnt_evt.acc_stall = acc_stall;
  assign cnt_evt.rd_beat = rd_beat;
  assign cnt_evt.wr_beat = wr_beat;

  // Input reader
  ty_fps_rd u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (rd_start),
      .i_stop         (stop),
      .i_addr         (job.in_addr),
      .i_count        (job.count[INDEX_W-1:0]),
      .i_stride16     (job.stride[4]),
      .o_idle         (rd_idle),
      .o_error        (rd_error),
      .o_beat         (rd_beat),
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
      .i_m_axi_rlast  (i_m_axi_rlast),
      .o_pair_valid   (pair_valid),
      .i_pair_ready   (pair_ready),
      .o_pair         (pair)
  );

  // Route points to the voxel pass, or straight to the store in SAMPLE mode
  assign sample_mode = (job.mode == MODE_SAMPLE);
  assign vox_in_valid = pair_valid && !sample_mode;
  assign load_valid = pair_valid && sample_mode;
  assign pair_ready = sample_mode ? load_ready : vox_in_ready;

  assign load_app.valid = pair.valid;
  assign load_app.point = pair.point;
  assign load_app.last = pair.last;

  // Voxel pass
  ty_fps_vox u_vox (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (vox_start),
      .i_stop       (stop),
      .i_edge_exp   (job.edge_exp),
      .i_start_index(job.start_index[INDEX_W-1:0]),
      .i_pair_valid (vox_in_valid),
      .o_pair_ready (vox_in_ready),
      .i_pair       (pair),
      .o_pt_valid   (vpt_valid),
      .i_pt_ready   (vpt_ready),
      .o_pt         (vpt),
      .o_done       (vox_done),
      .o_full       (vox_full),
      .o_voxels     (voxels),
      .o_start_slot (start_slot),
      .o_clearing   (clearing),
      .o_stall      (vox_stall)
  );

  // Accumulation and finish pass
  ty_fps_accum u_accum (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stop        (stop),
      .i_mean        (job.mean),
      .i_pt_valid    (vpt_valid),
      .o_pt_ready    (vpt_ready),
      .i_pt          (vpt),
      .o_idle        (acc_idle),
      .o_stall       (acc_stall),
      .i_finish_start(finish_start),
      .i_voxels      (voxels),
      .o_finish_done (finish_done),
      .o_rd_en       (acc_rd_en),
      .o_rd_bank     (acc_rd_bank),
      .o_rd_row      (acc_rd_row),
      .i_rdata       (acc_rdata),
      .o_wr_en       (acc_wr_en),
      .o_wr_bank     (acc_wr_bank),
      .o_wr_row      (acc_wr_row),
      .o_wdata       (acc_wdata),
      .o_app_valid   (fin_app_valid),
      .i_app_ready   (fin_app_ready),
      .o_app         (fin_app),
      .o_rec_valid   (vrec_valid),
      .i_rec_ready   (vrec_ready),
      .o_rec         (vrec)
  );

  // Appends come from the reader in SAMPLE mode and from the finish pass otherwise
  assign app_valid     = sample_mode ? load_valid : fin_app_valid;
  assign app           = sample_mode ? load_app : fin_app;
  assign load_ready    = app_ready;
  assign fin_app_ready = app_ready && !sample_mode;

  // Point store
  ty_fps_store u_store (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stop         (stop),
      .i_capture_index(capture_index),
      .o_start_point  (start_point),
      .i_acc_rd_en    (acc_rd_en),
      .i_acc_rd_bank  (acc_rd_bank),
      .i_acc_rd_row   (acc_rd_row),
      .o_acc_rdata    (acc_rdata),
      .i_acc_wr_en    (acc_wr_en),
      .i_acc_wr_bank  (acc_wr_bank),
      .i_acc_wr_row   (acc_wr_row),
      .i_acc_wdata    (acc_wdata),
      .i_app_valid    (app_valid),
      .o_app_ready    (app_ready),
      .i_app          (app),
      .i_wide_rd_en   (wide_rd_en),
      .i_wide_rd_row  (wide_rd_row),
      .o_wide_rdata   (wide_rdata),
      .i_wide_wr_en   (wide_wr_en),
      .i_wide_wr_row  (wide_wr_row),
      .i_wide_wdata   (wide_wdata)
  );

  // Distance lanes and argmax
  ty_fps_lanes u_lanes (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stop       (stop),
      .i_start      (smp_start),
      .i_entries    (smp_entries),
      .i_count      (smp_count),
      .i_first      (smp_first),
      .i_first_point(start_point),
      .o_done       (smp_done),
      .o_idle       (smp_idle),
      .o_rd_en      (wide_rd_en),
      .o_rd_row     (wide_rd_row),
      .i_rdata      (wide_rdata),
      .o_wr_en      (wide_wr_en),
      .o_wr_row     (wide_wr_row),
      .o_wdata      (wide_wdata),
      .o_rec_valid  (srec_valid),
      .i_rec_ready  (srec_ready),
      .o_rec        (srec)
  );

  // Record writer
  ty_fps_wr u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stop         (stop),
      .i_vox_addr     (job.vox_addr),
      .i_smp_addr     (job.smp_addr),
      .i_start        (start),
      .i_vrec_valid   (vrec_valid),
      .o_vrec_ready   (vrec_ready),
      .i_vrec         (vrec),
      .i_srec_valid   (srec_valid),
      .o_srec_ready   (srec_ready),
      .i_srec         (srec),
      .o_idle         (wr_idle),
      .o_error        (wr_error),
      .o_beat         (wr_beat),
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

`ifndef SYNTHESIS
  // Each store client owns the banks only in its own phase
  a_store_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((acc_rd_en || acc_wr_en) && (wide_rd_en || (|wide_wr_en))));
  a_rec_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(vrec_valid && srec_valid));
`endif

endmodule
