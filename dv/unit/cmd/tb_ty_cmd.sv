// Command path directed testbench

module tb_ty_cmd;
  import ty_pta_pkg::*;

  localparam addr_t RING = 40'h01_0000_1000;
  localparam int unsigned JOB_CYCLES = 30;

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
  logic                           bready_l = 1'b1;
  logic       [              1:0] bresp_l;
  logic                           arvalid_l = 1'b0;
  logic                           arready_l;
  logic       [  LITE_ADDR_W-1:0] araddr_l;
  logic                           rvalid_l;
  logic                           rready_l = 1'b1;
  logic       [  LITE_DATA_W-1:0] rdata_l;
  logic       [              1:0] rresp_l;
  logic                           irq;

  ring_ctrl_t                     ring_ctrl;
  ring_stat_t                     ring_stat;
  job_cfg_t                       cfg;
  perf_evt_t                      evt;
  logic                           build_start;
  logic                           attn_start;
  logic                           flush;
  logic                           build_done = 1'b0;
  logic                           build_err_valid = 1'b0;
  error_e                         build_err_code = ERR_TABLE_FULL;
  logic                           attn_done = 1'b0;
  logic                           attn_err_valid = 1'b0;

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

  logic                           arvalid;
  logic                           arready = 1'b1;
  logic       [     AXI_ID_W-1:0] arid;
  logic       [   AXI_ADDR_W-1:0] araddr;
  logic       [              7:0] arlen;
  logic                           rvalid = 1'b0;
  logic       [     AXI_ID_W-1:0] rid;
  logic       [   AXI_DATA_W-1:0] rdata;
  logic       [              1:0] rresp;
  logic                           rlast;
  logic                           awvalid_m;
  logic                           awready_m = 1'b1;
  logic       [     AXI_ID_W-1:0] awid;
  logic       [   AXI_ADDR_W-1:0] awaddr_m;
  logic       [              7:0] awlen;
  logic                           wvalid_m;
  logic                           wready_m = 1'b1;
  logic       [   AXI_DATA_W-1:0] wdata_m;
  logic       [   AXI_STRB_W-1:0] wstrb_m;
  logic                           wlast_m;
  logic                           bvalid_m = 1'b0;
  logic       [     AXI_ID_W-1:0] bid_m;
  logic       [              1:0] bresp_m;

  // Only the command client is used; the other clients stay idle
  assign rd_req_valid[RD_CLIENTS-1:1]  = '0;
  assign rd_req[RD_CLIENTS-1:1]        = '0;
  assign wr_req_valid[WR_CLIENTS-1:1]  = '0;
  assign wr_req[WR_CLIENTS-1:1]        = '0;
  assign wr_beat_valid[WR_CLIENTS-1:1] = '0;
  assign wr_beat[WR_CLIENTS-1:1]       = '0;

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
    .i_s_axil_bready (bready_l),
    .o_s_axil_bresp  (bresp_l),
    .i_s_axil_arvalid(arvalid_l),
    .o_s_axil_arready(arready_l),
    .i_s_axil_araddr (araddr_l),
    .o_s_axil_rvalid (rvalid_l),
    .i_s_axil_rready (rready_l),
    .o_s_axil_rdata  (rdata_l),
    .o_s_axil_rresp  (rresp_l),
    .o_ctrl          (ring_ctrl),
    .i_stat          (ring_stat),
    .i_evt           (evt),
    .i_occupancy     (OCCUPANCY_W'(123)),
    .i_stash_high    (5'd3),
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
    .i_build_err_valid(build_err_valid),
    .i_build_err_code (build_err_code),
    .i_build_voxels   (OCCUPANCY_W'(123)),
    .i_build_pages    (17'd45),
    .i_attn_done      (attn_done),
    .i_attn_err_valid (attn_err_valid),
    .i_rd_idle        (rd_idle),
    .i_wr_idle        (wr_idle),
    .i_rd_err         (rd_err),
    .i_wr_err         (wr_err),
    .i_evt            (evt)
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
    .i_m_axi_arready(arready),
    .o_m_axi_arid   (arid),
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
    .i_m_axi_awready(awready_m),
    .o_m_axi_awid   (awid),
    .o_m_axi_awaddr (awaddr_m),
    .o_m_axi_awlen  (awlen),
    .o_m_axi_awsize (),
    .o_m_axi_awburst(),
    .o_m_axi_wvalid (wvalid_m),
    .i_m_axi_wready (wready_m),
    .o_m_axi_wdata  (wdata_m),
    .o_m_axi_wstrb  (wstrb_m),
    .o_m_axi_wlast  (wlast_m),
    .i_m_axi_bvalid (bvalid_m),
    .o_m_axi_bready (),
    .i_m_axi_bid    (bid_m),
    .i_m_axi_bresp  (bresp_m)
  );

  int unsigned errors = 0;

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // ---------------------------------------------------------------- memory
  beat_t mem[addr_t];
  addr_t bad_read = '1;
  addr_t bad_write = '1;
  addr_t rd_addr_q[$];
  int    rd_left_q[$];
  int    rd_due_q[$];
  addr_t wr_addr_q[$];
  int    rd_delay = 0;
  int    cycle = 0;

  always @(posedge i_clk) cycle <= cycle + 1;

  function automatic beat_t mem_beat(addr_t addr);
    return mem.exists(addr) ? mem[addr] : '0;
  endfunction

  always @(posedge i_clk) begin
    rvalid   <= 1'b0;
    bvalid_m <= 1'b0;
    if (arvalid && arready) begin
      rd_addr_q.push_back(araddr);
      rd_left_q.push_back(int'(arlen));
      rd_due_q.push_back(cycle + rd_delay);
    end
    if (rd_addr_q.size() != 0 && rd_due_q[0] <= cycle) begin
      rvalid <= 1'b1;
      rid    <= '0;
      rdata  <= mem_beat(rd_addr_q[0]);
      rresp  <= (rd_addr_q[0] == bad_read) ? 2'b10 : 2'b00;
      rlast  <= (rd_left_q[0] == 0);
      if (rd_left_q[0] == 0) begin
        void'(rd_addr_q.pop_front());
        void'(rd_left_q.pop_front());
        void'(rd_due_q.pop_front());
      end else begin
        rd_addr_q[0] += 32;
        rd_left_q[0]--;
      end
    end
    if (awvalid_m && awready_m) wr_addr_q.push_back(awaddr_m);
    if (wvalid_m && wready_m) begin
      if (wr_addr_q.size() == 0) begin
        fail("W before AW");
      end else begin
        if (wstrb_m != '1) fail("status strobes");
        check_flush_for_status(wr_addr_q[0], wdata_m[7:0]);
        mem[wr_addr_q[0]] = wdata_m;
        bvalid_m <= 1'b1;
        bid_m    <= awid;
        bresp_m  <= (wr_addr_q[0] == bad_write) ? 2'b10 : 2'b00;
        void'(wr_addr_q.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------- stub units
  int unsigned records = 0;
  always @(posedge i_clk) begin
    build_done <= 1'b0;
    attn_done  <= 1'b0;
    evt        <= '0;
  end

  task automatic run_job(bit attention, int unsigned queries);
    repeat (JOB_CYCLES) @(posedge i_clk);
    if (attention) begin
      for (int q = 0; q < queries; q++) begin
        evt.query_done <= 1'b1;
        evt.capped     <= (q == 0);
        evt.page_fetch <= 1'b1;
        @(posedge i_clk);
      end
      attn_done <= 1'b1;
    end else begin
      build_done <= 1'b1;
    end
  endtask

  // ---------------------------------------------------------------- register access
  task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata_l <= data;
    wstrb_l <= strb;
    @(posedge i_clk);
    while (awvalid || wvalid) begin
      if (awready) awvalid <= 1'b0;
      if (wready) wvalid <= 1'b0;
      @(posedge i_clk);
    end
    while (!bvalid_l) @(posedge i_clk);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    arvalid_l <= 1'b1;
    araddr_l  <= addr;
    @(posedge i_clk);
    while (!arready_l) @(posedge i_clk);
    arvalid_l <= 1'b0;
    @(posedge i_clk);
    while (!rvalid_l) @(posedge i_clk);
    data = rdata_l;
    resp = rresp_l;
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_read(addr, data, resp);
    if (data !== value || resp !== 2'b00)
      fail($sformatf("%s: read %h resp %0d, expected %h", what, data, resp, value));
  endtask

  // ---------------------------------------------------------------- register port checks
  // Count requests taken and not yet answered. A response needs its request, a request
  // waits for the previous response, and a response holds until it is taken.
  int unsigned open_aw = 0;
  int unsigned open_w = 0;
  int unsigned open_ar = 0;
  logic        b_wait = 1'b0;
  logic [ 1:0] b_resp_held;
  logic        r_wait = 1'b0;
  logic [33:0] r_held;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (awready || wready || arready_l || bvalid_l || rvalid_l)
        fail("register port ready or valid in reset");
      open_aw = 0;
      open_w  = 0;
      open_ar = 0;
      b_wait <= 1'b0;
      r_wait <= 1'b0;
    end else begin
      if (bvalid_l && (open_aw == 0 || open_w == 0)) fail("B response without a write");
      if (rvalid_l && open_ar == 0) fail("R response without a read");
      if (b_wait && !(bvalid_l && bresp_l == b_resp_held)) fail("B response not held");
      if (r_wait && !(rvalid_l && {rresp_l, rdata_l} == r_held)) fail("R response not held");
      if (bvalid_l && bready_l && open_aw != 0 && open_w != 0) begin
        open_aw--;
        open_w--;
      end
      if (rvalid_l && rready_l && open_ar != 0) open_ar--;
      if (awvalid && awready) open_aw++;
      if (wvalid && wready) open_w++;
      if (arvalid_l && arready_l) open_ar++;
      if (open_aw > 1 || open_w > 1 || open_ar > 1 || (open_ar != 0 && (open_aw != 0 || open_w != 0)))
        fail("register port took a request before the previous response");
      b_wait      <= bvalid_l && !bready_l;
      b_resp_held <= bresp_l;
      r_wait      <= rvalid_l && !rready_l;
      r_held      <= {rresp_l, rdata_l};
    end
  end

  // Wait for the ready of one channel, at most a few cycles, and drop its valid
  typedef enum {
    CH_AW,
    CH_W,
    CH_AR
  } channel_e;

  function automatic logic channel_ready(channel_e channel);
    case (channel)
      CH_AW:   return awready;
      CH_W:    return wready;
      default: return arready_l;
    endcase
  endfunction

  task automatic wait_taken(channel_e channel, string what);
    int unsigned waited = 0;
    do begin
      @(posedge i_clk);
      if (++waited > 20) begin
        fail($sformatf("%s not taken", what));
        break;
      end
    end while (!channel_ready(channel));
    case (channel)
      CH_AW:   awvalid <= 1'b0;
      CH_W:    wvalid <= 1'b0;
      default: arvalid_l <= 1'b0;
    endcase
  endtask

  // Write with AW ahead of W by lead cycles (W ahead of AW when lead is negative), and bready
  // held low for b_hold cycles of B
  task automatic port_write(logic [11:0] addr, logic [31:0] data, int lead, int b_hold,
                            string what);
    int unsigned waited = 0;
    awaddr   <= addr;
    wdata_l  <= data;
    wstrb_l  <= 4'hF;
    bready_l <= 1'b0;
    if (lead > 0) begin
      awvalid <= 1'b1;
      wait_taken(CH_AW, {what, ": AW"});
      repeat (lead - 1) @(posedge i_clk);
      wvalid <= 1'b1;
      wait_taken(CH_W, {what, ": W"});
    end else begin
      wvalid <= 1'b1;
      wait_taken(CH_W, {what, ": W"});
      repeat (-lead - 1) @(posedge i_clk);
      awvalid <= 1'b1;
      wait_taken(CH_AW, {what, ": AW"});
    end
    do begin
      @(posedge i_clk);
      if (++waited > 20) begin
        fail($sformatf("%s: no B response", what));
        bready_l <= 1'b1;
        return;
      end
    end while (!bvalid_l);
    repeat (b_hold) @(posedge i_clk);
    bready_l <= 1'b1;
    @(posedge i_clk);
    if (!bvalid_l || bresp_l !== 2'b00) fail($sformatf("%s: B response lost or not OKAY", what));
  endtask

  // Read with rready held low for r_hold cycles of R
  task automatic port_read(logic [11:0] addr, int r_hold, logic [31:0] value, string what);
    int unsigned waited = 0;
    araddr_l  <= addr;
    rready_l  <= 1'b0;
    arvalid_l <= 1'b1;
    wait_taken(CH_AR, {what, ": AR"});
    do begin
      @(posedge i_clk);
      if (++waited > 20) begin
        fail($sformatf("%s: no R response", what));
        rready_l <= 1'b1;
        return;
      end
    end while (!rvalid_l);
    repeat (r_hold) @(posedge i_clk);
    rready_l <= 1'b1;
    @(posedge i_clk);
    if (!rvalid_l || rdata_l !== value || rresp_l !== 2'b00)
      fail($sformatf("%s: read %h resp %0d, expected %h", what, rdata_l, rresp_l, value));
  endtask

  // ---------------------------------------------------------------- descriptors
  function automatic addr_t desc_addr(int unsigned index);
    return RING + addr_t'(128 * index);
  endfunction

  task automatic put_desc(int unsigned index, logic [23:0][31:0] words);
    for (int b = 0; b < 4; b++) mem[desc_addr(index)+addr_t'(32*b)] = (b < 3) ? words[8*b+:8] : '0;
  endtask

  function automatic logic [23:0][31:0] build_desc(bit irq, bit wait_flag);
    logic [23:0][31:0] w = '0;
    w[0]  = 32'(OP_BUILD) | (32'(irq) << 8) | (32'(wait_flag) << 9);
    w[1]  = 32'd500 | (32'd3 << 16);
    w[2]  = 32'h1000;
    w[4]  = 32'h2000;
    w[6]  = 32'h3000;
    w[14] = 32'd100;
    return w;
  endfunction

  function automatic logic [23:0][31:0] attn_desc(bit irq, int unsigned count);
    logic [23:0][31:0] w = '0;
    w[0]  = 32'(OP_ATTN) | (32'(irq) << 8) | (32'd1 << 16) | (32'd6 << 20) | (32'd2 << 24);
    w[1]  = count;
    w[2]  = 32'h1_0000;
    w[4]  = 32'h2_0000;
    w[6]  = 32'h3_0000;
    w[8]  = 32'h4_0000;
    w[10] = 32'h5_0000;
    w[15] = 32'h3F80_0000;
    for (int h = 0; h < 8; h++) w[16+h] = 32'h3E00_0000;
    return w;
  endfunction

  task automatic expect_status(int unsigned index, error_e code, logic [31:0] word1,
                               logic [31:0] word2, logic [31:0] word3, string what);
    beat_t s;
    s = mem_beat(desc_addr(index) + 96);
    if (s[31:0] !== {1'b1, 23'd0, code}) fail($sformatf("%s: status code word %h", what, s[31:0]));
    if (s[63:32] !== word1 || s[95:64] !== word2 || s[127:96] !== word3)
      fail($sformatf("%s: status words %0d %0d %0d", what, s[63:32], s[95:64], s[127:96]));
    if (s[159:128] == 0) fail($sformatf("%s: no job cycles", what));
    if (s[255:160] != 0) fail($sformatf("%s: words 29 to 31 not zero", what));
  endtask

  task automatic wait_head(logic [31:0] head);
    int unsigned waited = 0;
    while (ring_stat.head != head) begin
      @(posedge i_clk);
      if (++waited > 2000) begin
        fail($sformatf("head did not reach %0d", head));
        return;
      end
    end
  endtask

  // Start a job stub on each start pulse
  always @(posedge i_clk) begin
    if (build_start)
      fork
        run_job(1'b0, 0);
      join_none
    if (attn_start)
      fork
        run_job(1'b1, cfg.count);
      join_none
  end

  // Flush pulses: at least two cycles, down only after both masters were idle
  int unsigned flush_len = 0;
  int unsigned flush_pulses = 0;
  int unsigned flush_faults = 0;
  logic        flush_d = 1'b0;
  logic        idle_d = 1'b0;

  always @(posedge i_clk) begin
    flush_d <= flush;
    idle_d  <= rd_idle && wr_idle;
    if (!i_rst_n) begin
      flush_len = 0;
    end else if (flush) begin
      if (!flush_d) flush_pulses++;
      flush_len++;
    end else if (flush_d) begin
      if (flush_len < 2) fail($sformatf("flush held %0d cycle", flush_len));
      if (!idle_d) fail("flush fell before both masters were idle");
      flush_len = 0;
    end
  end

  // Every status write of a failed job follows exactly one flush, and an OK job has none
  task automatic check_flush_for_status(addr_t addr, logic [7:0] code);
    if (flush) fail("status written during a flush");
    if (code != 8'(ERR_NONE)) flush_faults++;
    if (flush_pulses != ((code != 8'(ERR_NONE)) ? 1 : 0))
      fail($sformatf("status of %h with code %0d after %0d flush pulses", addr, code, flush_pulses));
    flush_pulses = 0;
  endtask

  initial begin
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] busy_cycles;
    logic [31:0] queries;
    logic [31:0] fetches;
    logic [31:0] capped;
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    $display("tb_ty_cmd: reset and register map");
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    expect_reg(12'h000, 32'h5459_0100, "ID");
    expect_reg(12'h004, 32'h3, "CONFIG");
    reg_read(12'h038, data, resp);
    if (resp !== 2'b10 || data !== 0) fail("unmapped read");
    reg_write(12'h038, 32'h1);
    if (bresp_l !== 2'b10) fail("unmapped write");
    reg_write(12'h000, 32'h1);
    if (bresp_l !== 2'b00) fail("read-only write");
    reg_write(12'h018, 32'h0000_10FF);
    reg_write(12'h01C, 32'h0000_0001);
    reg_write(12'h020, 32'h4);
    reg_write(12'h014, 32'h3);
    expect_reg(12'h018, 32'h0000_1080, "RING_BASE_LO");
    reg_write(12'h018, 32'h0000_1000);
    reg_write(12'h024, 32'hAABB_CCDD, 4'b0101);
    expect_reg(12'h024, 32'h00BB_00DD, "byte strobes");
    reg_write(12'h024, 32'h0);

    $display("tb_ty_cmd: build then attention");
    put_desc(0, build_desc(1'b1, 1'b0));
    put_desc(1, attn_desc(1'b1, 5));
    reg_write(12'h008, 32'h1);
    reg_write(12'h018, 32'h0000_2000);
    expect_reg(12'h018, 32'h0000_1000, "ring base locked while enabled");
    reg_write(12'h024, 32'd2);
    wait_head(2);
    expect_status(0, ERR_NONE, 500, 123, 45, "build");
    expect_status(1, ERR_NONE, 5, 1, 5, "attention");
    if (cfg.edge_exp !== 4'd3) fail("attention edge exponent");
    expect_reg(12'h00C, 32'h4, "STATUS table valid");
    expect_reg(12'h010, 32'h1, "IRQ_STATUS done");
    if (!irq) fail("irq low");
    reg_write(12'h010, 32'h1);
    expect_reg(12'h010, 32'h0, "IRQ_STATUS cleared");
    expect_reg(12'h044, 32'd5, "PERF_QUERIES");

    $display("tb_ty_cmd: descriptor error, halt and resume");
    put_desc(2, '0);
    put_desc(3, attn_desc(1'b0, 2));
    reg_write(12'h024, 32'd4);
    wait_head(3);
    repeat (20) @(posedge i_clk);
    expect_status(2, ERR_DESC, 0, 0, 0, "bad opcode");
    expect_reg(12'h030, 32'd1, "ERR_INFO");
    expect_reg(12'h034, 32'd2, "ERR_HEAD");
    expect_reg(12'h00C, 32'h0000_0106, "STATUS halted");
    if (ring_stat.head != 3) fail("engine ran while halted");
    reg_write(12'h008, 32'h5);
    wait_head(4);
    expect_status(3, ERR_NONE, 2, 1, 2, "after resume");

    $display("tb_ty_cmd: WAIT released after the fetch");
    put_desc(4, build_desc(1'b0, 1'b1));
    reg_write(12'h028, 32'd4);
    reg_write(12'h024, 32'd5);
    repeat (200) @(posedge i_clk);
    if (ring_stat.head != 4 || !ring_stat.busy) fail("WAIT descriptor not held");
    reg_write(12'h028, 32'd5);
    wait_head(5);
    expect_status(4, ERR_NONE, 500, 123, 45, "released build");

    $display("tb_ty_cmd: ABORT while held, then NO_TABLE");
    put_desc(5, build_desc(1'b0, 1'b1));
    put_desc(6, attn_desc(1'b0, 1));
    reg_write(12'h024, 32'd6);
    repeat (50) @(posedge i_clk);
    reg_write(12'h008, 32'h3);
    wait_head(6);
    expect_status(5, ERR_ABORTED, 0, 0, 0, "aborted");
    expect_reg(12'h030, 32'd6, "ERR_INFO aborted");
    reg_write(12'h008, 32'h5);
    reg_write(12'h024, 32'd7);
    wait_head(7);
    expect_status(6, ERR_NONE, 1, 1, 1, "table still valid after a build that never started");

    $display("tb_ty_cmd: build error, then NO_TABLE");
    put_desc(7, build_desc(1'b0, 1'b0));
    put_desc(8, attn_desc(1'b0, 1));
    reg_write(12'h024, 32'd9);
    fork
      begin
        @(posedge build_start);
        repeat (5) @(posedge i_clk);
        build_err_valid <= 1'b1;
        @(posedge i_clk);
        build_err_valid <= 1'b0;
      end
    join_none
    wait_head(8);
    expect_status(7, ERR_TABLE_FULL, 0, 123, 45, "table full");
    reg_write(12'h008, 32'h5);
    wait_head(9);
    expect_status(8, ERR_NO_TABLE, 0, 0, 0, "no table");
    reg_write(12'h008, 32'h5);

    $display("tb_ty_cmd: bus error on the fetch and on the status write");
    put_desc(9, build_desc(1'b0, 1'b0));
    bad_read = desc_addr(9) + 32;
    reg_write(12'h024, 32'd10);
    wait_head(10);
    expect_status(9, ERR_BUS, 0, 0, 0, "fetch error");
    reg_write(12'h008, 32'h5);
    put_desc(10, build_desc(1'b0, 1'b0));
    bad_write = desc_addr(10) + 96;
    reg_write(12'h024, 32'd11);
    wait_head(11);
    repeat (20) @(posedge i_clk);
    expect_reg(12'h030, 32'h105, "ERR_INFO status failed");
    expect_reg(12'h034, 32'd10, "ERR_HEAD status failed");
    expect_reg(12'h00C, 32'h0000_0502, "STATUS after failed status write");
    bad_write = '1;
    bad_read  = '1;

    $display("tb_ty_cmd: ABORT while the fetch is outstanding");
    reg_write(12'h008, 32'h5);
    put_desc(11, build_desc(1'b0, 1'b0));
    rd_delay = 60;
    reg_write(12'h024, 32'd12);
    wait (rd_addr_q.size() != 0);
    repeat (5) @(posedge i_clk);
    reg_write(12'h008, 32'h3);
    wait_head(12);
    expect_status(11, ERR_ABORTED, 0, 0, 0, "abort during the fetch");
    rd_delay = 0;

    $display("tb_ty_cmd: build, then an attention error");
    reg_write(12'h008, 32'h5);
    put_desc(12, build_desc(1'b0, 1'b0));
    put_desc(13, attn_desc(1'b0, 4));
    reg_write(12'h024, 32'd14);
    fork
      begin
        @(posedge attn_start);
        repeat (3) @(posedge i_clk);
        attn_err_valid <= 1'b1;
        @(posedge i_clk);
        attn_err_valid <= 1'b0;
      end
    join_none
    wait_head(14);
    expect_status(12, ERR_NONE, 500, 123, 45, "build before the attention error");
    expect_status(13, ERR_DESC, 0, 0, 0, "attention error");
    if (flush_faults != 7) fail($sformatf("%0d failed jobs saw a flush, expected 7", flush_faults));

    // Let the job stubs of the failed job finish their events
    repeat (100) @(posedge i_clk);

    $display("tb_ty_cmd: PERF_CLEAR and its neighbouring CTRL bits");
    reg_write(12'h008, 32'h5);
    reg_read(12'h040, busy_cycles, resp);
    reg_read(12'h044, queries, resp);
    reg_read(12'h048, fetches, resp);
    reg_read(12'h054, capped, resp);
    if (busy_cycles == 0 || queries == 0 || fetches == 0 || capped == 0)
      fail("counters did not count before PERF_CLEAR");
    reg_write(12'h008, 32'h0000_0008, 4'b1110);
    reg_write(12'h008, 32'hFFFF_FFF7);
    reg_write(12'h008, 32'h1);
    expect_reg(12'h008, 32'h1, "CTRL after reserved bits");
    expect_reg(12'h040, busy_cycles, "PERF_BUSY kept without PERF_CLEAR");
    expect_reg(12'h044, queries, "PERF_QUERIES kept without PERF_CLEAR");
    expect_reg(12'h048, fetches, "PERF_PAGE_FETCH kept without PERF_CLEAR");
    expect_reg(12'h054, capped, "PERF_CAPPED kept without PERF_CLEAR");
    if (ring_stat.halted || ring_stat.busy) fail("ABORT or RESUME acted while idle");
    reg_write(12'h008, 32'h9);
    expect_reg(12'h008, 32'h1, "CTRL reads ENABLE alone");
    for (int r = 0; r < 7; r++) begin
      logic [11:0] counter;
      counter = (r == 6) ? 12'h060 : 12'(12'h040 + 4 * r);
      expect_reg(counter, 32'd0, $sformatf("counter at %h after PERF_CLEAR", counter));
    end
    expect_reg(12'h058, 32'd123, "TABLE_OCCUPANCY not cleared");
    expect_reg(12'h05C, 32'd3, "STASH_HIGH not cleared");
    put_desc(14, attn_desc(1'b0, 3));
    reg_write(12'h024, 32'd15);
    wait_head(15);
    expect_status(14, ERR_NONE, 3, 1, 3, "attention after PERF_CLEAR");
    expect_reg(12'h044, 32'd3, "PERF_QUERIES counts again after PERF_CLEAR");
    expect_reg(12'h048, 32'd3, "PERF_PAGE_FETCH counts again after PERF_CLEAR");
    expect_reg(12'h054, 32'd1, "PERF_CAPPED counts again after PERF_CLEAR");
    reg_read(12'h040, data, resp);
    if (data == 0 || data >= busy_cycles) fail($sformatf("PERF_BUSY %0d after PERF_CLEAR", data));
    if (flush_faults != 7) fail("a job without error raised the flush");

    $display("tb_ty_cmd: register port, AW and W apart, held responses");
    port_write(12'h024, 32'h0000_0123, 3, 0, "AW three cycles ahead of W");
    port_read(12'h024, 0, 32'h0000_0123, "TAIL after AW ahead");
    port_write(12'h028, 32'h0000_0456, -2, 4, "W two cycles ahead of AW");
    port_read(12'h028, 5, 32'h0000_0456, "RELEASE after W ahead");
    port_write(12'h024, 32'h0000_0789, 1, 3, "AW one cycle ahead of W");
    port_write(12'h028, 32'h0000_0abc, -1, 0, "W one cycle ahead of AW");
    port_read(12'h024, 2, 32'h0000_0789, "TAIL after AW one ahead");
    port_read(12'h028, 0, 32'h0000_0abc, "RELEASE after W one ahead");

    $display("tb_ty_cmd: reset with B waiting, then a write in the first cycle after reset");
    awaddr   <= 12'h024;
    wdata_l  <= 32'h0000_0321;
    wstrb_l  <= 4'hF;
    bready_l <= 1'b0;
    awvalid  <= 1'b1;
    wvalid   <= 1'b1;
    wait_taken(CH_AW, "write before reset");
    wvalid <= 1'b0;
    repeat (3) @(posedge i_clk);
    if (!bvalid_l) fail("no B response before reset");
    i_rst_n <= 1'b0;
    repeat (3) @(posedge i_clk);
    bready_l <= 1'b1;
    awaddr   <= 12'h028;
    wdata_l  <= 32'h0000_0654;
    awvalid  <= 1'b1;
    wvalid   <= 1'b1;
    i_rst_n  <= 1'b1;
    @(posedge i_clk);
    if (!(awready && wready)) fail("write not taken in the first cycle after reset");
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    @(posedge i_clk);
    if (!bvalid_l) fail("no B response for the first write after reset");
    expect_reg(12'h024, 32'h0, "TAIL reset");
    expect_reg(12'h028, 32'h0000_0654, "RELEASE written in the first cycle after reset");

    $display("tb_ty_cmd: reset with R waiting, then a read in the first cycle after reset");
    araddr_l  <= 12'h000;
    rready_l  <= 1'b0;
    arvalid_l <= 1'b1;
    wait_taken(CH_AR, "read before reset");
    repeat (2) @(posedge i_clk);
    if (!rvalid_l) fail("no R response before reset");
    i_rst_n <= 1'b0;
    repeat (2) @(posedge i_clk);
    rready_l  <= 1'b1;
    araddr_l  <= 12'h028;
    arvalid_l <= 1'b1;
    i_rst_n   <= 1'b1;
    @(posedge i_clk);
    if (!arready_l) fail("read not taken in the first cycle after reset");
    arvalid_l <= 1'b0;
    @(posedge i_clk);
    if (!rvalid_l || rdata_l !== 32'h0) fail("first read after reset");

    repeat (10) @(posedge i_clk);
    if (errors == 0) $display("tb_ty_cmd: PASS");
    else $error("tb_ty_cmd: FAIL with %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $error("tb_ty_cmd: watchdog");
    $finish;
  end

endmodule
