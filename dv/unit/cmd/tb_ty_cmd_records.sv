// Record counts across a flush

module tb_ty_cmd_records;
  import ty_pta_pkg::*;

  localparam addr_t RING = 40'h01_0000_1000;
  localparam int unsigned QUERIES = 24;
  localparam int unsigned FEED_GAP = 20;
  localparam int unsigned B_DELAY = 200;
  localparam int unsigned BUILD_CYCLES = 20;
  localparam int unsigned ABORT_AFTER = 4;
  localparam int unsigned RUN_LIMIT = 200000;
  localparam logic [1:0] RESP_OK = 2'b00;
  localparam logic [1:0] RESP_SLV = 2'b10;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1 i_clk = !i_clk;

  // Register port
  logic                           awvalid = 1'b0;
  logic                           awready;
  logic       [  LITE_ADDR_W-1:0] awaddr;
  logic                           wvalid = 1'b0;
  logic                           wready;
  logic       [  LITE_DATA_W-1:0] wdata_l;
  logic       [LITE_DATA_W/8-1:0] wstrb_l;
  logic                           bvalid_l;
  logic       [              1:0] bresp_l;
  logic                           arvalid_l = 1'b0;
  logic                           arready_l;
  logic       [  LITE_ADDR_W-1:0] araddr_l;
  logic                           rvalid_l;
  logic       [  LITE_DATA_W-1:0] rdata_l;
  logic       [              1:0] rresp_l;
  logic                           irq;

  // Command processor and units
  ring_ctrl_t                     ring_ctrl;
  ring_stat_t                     ring_stat;
  job_cfg_t                       cfg;
  perf_evt_t                      evt;
  logic                           build_start;
  logic                           attn_start;
  logic                           flush;
  logic                           build_done = 1'b0;
  logic                           attn_done;
  logic                           evt_query;

  // Output writer inputs
  logic                           meta_valid = 1'b0;
  logic                           meta_ready;
  rec_meta_t                      meta;
  logic                           res_valid = 1'b0;
  logic                           res_ready;
  attn_res_t                      res;

  // Memory master clients
  logic       [   RD_CLIENTS-1:0] rd_req_valid;
  logic       [   RD_CLIENTS-1:0] rd_req_ready;
  rd_req_t    [   RD_CLIENTS-1:0] rd_req;
  logic       [   RD_CLIENTS-1:0] rd_beat_valid;
  rd_beat_t                       rd_beat;
  logic                           rd_idle;
  logic                           rd_err;
  logic       [   WR_CLIENTS-1:0] wr_req_valid;
  logic       [   WR_CLIENTS-1:0] wr_req_ready;
  wr_req_t    [   WR_CLIENTS-1:0] wr_req;
  logic       [   WR_CLIENTS-1:0] wr_beat_valid;
  logic       [   WR_CLIENTS-1:0] wr_beat_ready;
  wr_beat_t   [   WR_CLIENTS-1:0] wr_beat;
  logic       [   WR_CLIENTS-1:0] wr_done;
  logic       [   WR_CLIENTS-1:0] wr_done_err;
  logic                           wr_idle;
  logic                           wr_err;

  // AXI4 master
  logic                           arvalid;
  logic       [   AXI_ADDR_W-1:0] araddr;
  logic       [              7:0] arlen;
  logic                           rvalid = 1'b0;
  logic       [     AXI_ID_W-1:0] rid = '0;
  logic       [   AXI_DATA_W-1:0] rdata;
  logic       [              1:0] rresp;
  logic                           rlast;
  logic                           awvalid_m;
  logic       [     AXI_ID_W-1:0] awid;
  logic       [   AXI_ADDR_W-1:0] awaddr_m;
  logic       [              7:0] awlen;
  logic                           wvalid_m;
  logic       [   AXI_DATA_W-1:0] wdata_m;
  logic       [   AXI_STRB_W-1:0] wstrb_m;
  logic                           wlast_m;
  logic                           bvalid_m = 1'b0;
  logic       [     AXI_ID_W-1:0] bid_m;
  logic       [              1:0] bresp_m;

  // Idle clients
  assign rd_req_valid[RD_CLIENTS-1:1] = '0;
  assign rd_req[RD_CLIENTS-1:1]       = '0;
  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_idle_writers
    if (client != WR_STATUS && client != WR_OUT) begin : g_idle
      assign wr_req_valid[client]  = 1'b0;
      assign wr_req[client]        = '0;
      assign wr_beat_valid[client] = 1'b0;
      assign wr_beat[client]       = '0;
    end
  end

  always_comb begin
    evt            = '0;
    evt.query_done = evt_query;
  end

  ty_regs u_regs (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_s_axil_awvalid(awvalid),
    .o_s_axil_awready(awready),
    .i_s_axil_awaddr (awaddr),
    .i_s_axil_wvalid (wvalid),
    .o_s_axil_wready (wready),
    .i_s_axil_wdata  (wdata_l),
    .i_s_axil_wstrb  (wstrb_l),
    .o_s_axil_bvalid (bvalid_l),
    .i_s_axil_bready (1'b1),
    .o_s_axil_bresp  (bresp_l),
    .i_s_axil_arvalid(arvalid_l),
    .o_s_axil_arready(arready_l),
    .i_s_axil_araddr (araddr_l),
    .o_s_axil_rvalid (rvalid_l),
    .i_s_axil_rready (1'b1),
    .o_s_axil_rdata  (rdata_l),
    .o_s_axil_rresp  (rresp_l),
    .o_ctrl          (ring_ctrl),
    .i_stat          (ring_stat),
    .i_evt           (evt),
    .i_occupancy     (OCCUPANCY_W'(7)),
    .i_stash_high    (5'd0),
    .o_irq           (irq)
  );

  ty_cmd u_cmd (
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
    .o_cfg            (cfg),
    .o_build_start    (build_start),
    .o_attn_start     (attn_start),
    .o_flush          (flush),
    .i_build_done     (build_done),
    .i_build_err_valid(1'b0),
    .i_build_err_code (ERR_NONE),
    .i_build_voxels   (OCCUPANCY_W'(7)),
    .i_build_pages    (17'd3),
    .i_attn_done      (attn_done),
    .i_attn_err_valid (1'b0),
    .i_rd_idle        (rd_idle),
    .i_wr_idle        (wr_idle),
    .i_rd_err         (rd_err),
    .i_wr_err         (wr_err),
    .i_evt            (evt)
  );

  ty_out u_out (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flush        (flush),
    .i_start        (attn_start),
    .i_cfg          (cfg),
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
    .o_evt_query    (evt_query)
  );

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
    .o_m_axi_arvalid(arvalid),
    .i_m_axi_arready(1'b1),
    .o_m_axi_arid   (),
    .o_m_axi_araddr (araddr),
    .o_m_axi_arlen  (arlen),
    .o_m_axi_arsize (),
    .o_m_axi_arburst(),
    .i_m_axi_rvalid (rvalid),
    .o_m_axi_rready (),
    .i_m_axi_rid    (rid),
    .i_m_axi_rdata  (rdata),
    .i_m_axi_rresp  (rresp),
    .i_m_axi_rlast  (rlast)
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
    .o_pending      (),
    .o_idle         (wr_idle),
    .o_err          (wr_err),
    .o_m_axi_awvalid(awvalid_m),
    .i_m_axi_awready(1'b1),
    .o_m_axi_awid   (awid),
    .o_m_axi_awaddr (awaddr_m),
    .o_m_axi_awlen  (awlen),
    .o_m_axi_awsize (),
    .o_m_axi_awburst(),
    .o_m_axi_wvalid (wvalid_m),
    .i_m_axi_wready (1'b1),
    .o_m_axi_wdata  (wdata_m),
    .o_m_axi_wstrb  (wstrb_m),
    .o_m_axi_wlast  (wlast_m),
    .i_m_axi_bvalid (bvalid_m),
    .o_m_axi_bready (),
    .i_m_axi_bid    (bid_m),
    .i_m_axi_bresp  (bresp_m)
  );

  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic fail(string msg);
    errors++;
    $error("tb_ty_cmd_records: %s", msg);
  endtask

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > RUN_LIMIT) begin
      $error("tb_ty_cmd_records: FAIL, cycle watchdog at %0d cycles", RUN_LIMIT);
      $finish;
    end
  end

  // ---------------------------------------------------------------- memory
  beat_t                      mem             [addr_t];
  addr_t                      bad_record = '1;
  addr_t                      rd_addr_q       [     $];
  int                         rd_left_q       [     $];
  addr_t                      aw_addr_q       [     $];
  logic        [AXI_ID_W-1:0] aw_id_q         [     $];
  int                         w_beat = 0;
  int unsigned                b_due_q         [     $];
  logic        [AXI_ID_W-1:0] b_id_q          [     $];
  logic        [         1:0] b_resp_q        [     $];
  int unsigned                last_w_out = 0;

  function automatic beat_t mem_beat(addr_t addr);
    return mem.exists(addr) ? mem[addr] : '0;
  endfunction

  // Answer reads at once and each burst B_DELAY cycles after its last W beat
  always @(posedge i_clk) begin
    rvalid   <= 1'b0;
    bvalid_m <= 1'b0;
    if (arvalid) begin
      rd_addr_q.push_back(araddr);
      rd_left_q.push_back(int'(arlen));
    end
    if (rd_addr_q.size() != 0) begin
      rvalid <= 1'b1;
      rdata  <= mem_beat(rd_addr_q[0]);
      rresp  <= RESP_OK;
      rlast  <= (rd_left_q[0] == 0);
      if (rd_left_q[0] == 0) begin
        void'(rd_addr_q.pop_front());
        void'(rd_left_q.pop_front());
      end else begin
        rd_addr_q[0] += 32;
        rd_left_q[0]--;
      end
    end
    if (awvalid_m) begin
      aw_addr_q.push_back(awaddr_m);
      aw_id_q.push_back(awid);
    end
    if (wvalid_m) begin
      if (aw_addr_q.size() == 0) begin
        fail("W beat before its address");
      end else begin
        mem[aw_addr_q[0]+addr_t'(32*w_beat)] = wdata_m;
        w_beat++;
        if (wlast_m) begin
          b_due_q.push_back(cycle + B_DELAY);
          b_id_q.push_back(aw_id_q[0]);
          b_resp_q.push_back((aw_addr_q[0] == bad_record) ? RESP_SLV : RESP_OK);
          if (aw_id_q[0] == AXI_ID_W'(WR_OUT)) last_w_out++;
          void'(aw_addr_q.pop_front());
          void'(aw_id_q.pop_front());
          w_beat = 0;
        end
      end
    end
    if (b_due_q.size() != 0 && b_due_q[0] <= cycle) begin
      bvalid_m <= 1'b1;
      bid_m    <= b_id_q[0];
      bresp_m  <= b_resp_q[0];
      void'(b_due_q.pop_front());
      void'(b_id_q.pop_front());
      void'(b_resp_q.pop_front());
    end
  end

  // ---------------------------------------------------------------- record responses seen on B
  int unsigned out_responses = 0;
  int unsigned out_errors = 0;
  int unsigned flush_responses = 0;
  int unsigned idle_after_response = 0;
  logic        out_b_d = 1'b0;
  logic        wr_idle_d = 1'b0;

  // Count record responses, and those followed in the next cycle by the write master's idle
  always @(posedge i_clk) begin
    out_b_d   <= bvalid_m && bid_m == AXI_ID_W'(WR_OUT);
    wr_idle_d <= wr_idle;
    if (bvalid_m && bid_m == AXI_ID_W'(WR_OUT)) begin
      out_responses++;
      if (bresp_m[1]) out_errors++;
      if (flush) flush_responses++;
    end
    if (out_b_d && wr_idle && !wr_idle_d && flush) idle_after_response++;
  end

  // ---------------------------------------------------------------- stub units
  int unsigned feed_left = 0;
  int unsigned feed_wait = 0;
  int unsigned feed_query = 0;
  int unsigned build_wait = 0;

  // Hand ty_out one record every FEED_GAP cycles; the flush empties the upstream units
  always @(posedge i_clk) begin
    build_done <= 1'b0;
    if (build_start) build_wait = BUILD_CYCLES;
    else if (build_wait == 1) build_done <= 1'b1;
    if (build_wait != 0) build_wait--;

    if (!i_rst_n || flush) begin
      meta_valid <= 1'b0;
      res_valid  <= 1'b0;
      feed_left = 0;
    end else begin
      if (attn_start) begin
        feed_left  = cfg.count;
        feed_query = 0;
        feed_wait  = FEED_GAP;
      end
      if (meta_valid && meta_ready) meta_valid <= 1'b0;
      if (res_valid && res_ready) res_valid <= 1'b0;
      if (!(meta_valid && !meta_ready) && !(res_valid && !res_ready) && feed_left != 0) begin
        if (feed_wait != 0) begin
          feed_wait--;
        end else begin
          meta        <= '0;
          meta.qidx   <= query_idx_t'(feed_query);
          meta.found  <= CAND_CNT_W'(8);
          meta.n_sel  <= SEL_CNT_W'(8);
          res         <= '0;
          res.first   <= 1'b1;
          res.last    <= 1'b1;
          res.wsum[0] <= WSUM_W'(65536);
          res.acc[0]  <= ACC_W'(feed_query + 1);
          meta_valid  <= 1'b1;
          res_valid   <= 1'b1;
          feed_query++;
          feed_left--;
          feed_wait = FEED_GAP;
        end
      end
    end
  end

  // ---------------------------------------------------------------- register access
  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata_l <= data;
    wstrb_l <= 4'hF;
    @(posedge i_clk);
    while (awvalid || wvalid) begin
      if (awready) awvalid <= 1'b0;
      if (wready) wvalid <= 1'b0;
      @(posedge i_clk);
    end
    while (!bvalid_l) @(posedge i_clk);
    @(posedge i_clk);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    arvalid_l <= 1'b1;
    araddr_l  <= addr;
    @(posedge i_clk);
    while (!arready_l) @(posedge i_clk);
    arvalid_l <= 1'b0;
    @(posedge i_clk);
    while (!rvalid_l) @(posedge i_clk);
    data = rdata_l;
    @(posedge i_clk);
  endtask

  // ---------------------------------------------------------------- descriptors
  function automatic addr_t desc_addr(int unsigned index);
    return RING + addr_t'(128 * index);
  endfunction

  task automatic put_desc(int unsigned index, logic [23:0][31:0] words);
    for (int b = 0; b < 4; b++) mem[desc_addr(index)+addr_t'(32*b)] = (b < 3) ? words[8*b+:8] : '0;
  endtask

  function automatic logic [23:0][31:0] build_desc();
    logic [23:0][31:0] w = '0;
    w[DW_CTRL]        = 32'(OP_BUILD);
    w[DW_COUNT]       = 32'd100 | (32'd3 << 16);
    w[DW_SRC]         = 32'h1000;
    w[DW_AUX]         = 32'h2000;
    w[DW_COORD]       = 32'h3000;
    w[DW_POOL_RADIUS] = 32'd100;
    return w;
  endfunction

  // k = 8, C = 4, H = 1, no bias or radius
  function automatic logic [23:0][31:0] attn_desc(addr_t out_base);
    logic [23:0][31:0] w = '0;
    w[DW_CTRL] = 32'(OP_ATTN) | (32'd0 << DW0_K_LSB) | (32'd2 << DW0_C_LSB) | (32'd0 << DW0_H_LSB);
    w[DW_COUNT] = QUERIES;
    w[DW_SRC] = 32'h1_0000;
    w[DW_AUX] = 32'h2_0000;
    w[DW_COORD] = 32'h3_0000;
    w[DW_KV] = 32'h4_0000;
    w[DW_OUT] = out_base[31:0];
    w[DW_OUT+1] = 32'(out_base[AXI_ADDR_W-1:32]);
    w[DW_OUT_SCALE] = 32'h3F80_0000;
    w[DW_HEAD_SCALE] = 32'h3E00_0000;
    return w;
  endfunction

  task automatic wait_head(logic [31:0] head);
    int unsigned waited = 0;
    while (ring_stat.head != head) begin
      @(posedge i_clk);
      if (++waited > 20000) begin
        fail($sformatf("head did not reach %0d", head));
        return;
      end
    end
    repeat (4) @(posedge i_clk);
  endtask

  // Run descriptor index as an attention job and compare word 25 and PERF_QUERIES with the
  // record responses that the memory sent
  task automatic attn_job(int unsigned index, addr_t out_base, error_e code, bit abort,
                          string what);
    logic  [31:0] queries_before;
    logic  [31:0] queries_after;
    beat_t        status;
    put_desc(index, attn_desc(out_base));
    reg_read(12'h044, queries_before);
    out_responses       = 0;
    out_errors          = 0;
    flush_responses     = 0;
    idle_after_response = 0;
    last_w_out          = 0;
    reg_write(12'h024, index + 1);
    if (abort) begin
      wait (last_w_out >= ABORT_AFTER);
      reg_write(12'h008, 32'h3);
    end
    wait_head(index + 1);
    reg_read(12'h044, queries_after);
    status = mem_beat(desc_addr(index) + 96);
    $display(
        "tb_ty_cmd_records: %s: code %0d, %0d record responses (%0d errors, %0d in the flush), word 25 %0d, PERF_QUERIES up %0d",
        what, status[7:0], out_responses, out_errors, flush_responses, status[63:32],
        queries_after - queries_before);
    if (status[31:0] !== {1'b1, 23'd0, code})
      fail($sformatf("%s: status word 24 %h, expected code %0d", what, status[31:0], code));
    if (status[63:32] !== out_responses)
      fail($sformatf(
           "%s: word 25 %0d, %0d record responses were sent", what, status[63:32], out_responses));
    if (queries_after - queries_before !== out_responses)
      fail($sformatf(
           "%s: PERF_QUERIES up %0d, %0d record responses were sent",
           what,
           queries_after - queries_before,
           out_responses
           ));
    if (code != ERR_NONE) begin
      if (flush_responses == 0)
        fail($sformatf("%s: no record response arrived in the flush", what));
      if (idle_after_response == 0)
        fail($sformatf("%s: the write master never went idle right after a record response", what));
      reg_write(12'h008, 32'h5);
    end
  endtask

  initial begin
    logic [31:0] data;
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    $display("tb_ty_cmd_records: reset, ring and table");
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    reg_write(12'h018, RING[31:0]);
    reg_write(12'h01C, 32'(RING[AXI_ADDR_W-1:32]));
    reg_write(12'h020, 32'h4);
    reg_write(12'h008, 32'h1);
    put_desc(0, build_desc());
    reg_write(12'h024, 32'd1);
    wait_head(1);
    reg_read(12'h00C, data);
    if (!data[2]) fail("no valid table after the build");

    $display("tb_ty_cmd_records: every response OKAY");
    attn_job(1, 40'h00_0005_0000, ERR_NONE, 1'b0, "no error");
    if (out_responses != QUERIES)
      fail($sformatf("%0d record responses, expected %0d", out_responses, QUERIES));

    $display("tb_ty_cmd_records: SLVERR on the third record");
    bad_record = 40'h00_0006_0000 + addr_t'(2 << 8);
    attn_job(2, 40'h00_0006_0000, ERR_BUS, 1'b0, "SLVERR");
    bad_record = '1;
    reg_read(12'h030, data);
    if (data[7:0] != 8'(ERR_BUS)) fail($sformatf("ERR_INFO %h after SLVERR", data));

    $display("tb_ty_cmd_records: ABORT with records in flight");
    attn_job(3, 40'h00_0007_0000, ERR_ABORTED, 1'b1, "ABORT");

    $display("tb_ty_cmd_records: a clean job after both");
    attn_job(4, 40'h00_0008_0000, ERR_NONE, 1'b0, "after the flushes");

    repeat (10) @(posedge i_clk);
    if (errors == 0) $display("tb_ty_cmd_records: PASS");
    else $error("tb_ty_cmd_records: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
