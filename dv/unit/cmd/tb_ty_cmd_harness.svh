// Command path testbench harness

// The including testbench declares, ahead of this file, the parameters TB_NAME, RUN_LIMIT,
// VOXELS, PAGES, STASH_HIGH, WRITE_DELAY, ACCESS_GAP, HEAD_LIMIT, HEAD_GAP and OUT_WRITER,
// the job unit signals build_done, build_err_valid, build_err_code, attn_done, attn_err_valid
// and evt, and the task observe_write that the memory calls on every W beat.

localparam addr_t RING = 40'h01_0000_1000;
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

// Command processor
ring_ctrl_t                     ring_ctrl;
ring_stat_t                     ring_stat;
job_cfg_t                       cfg;
logic                           build_start;
logic                           attn_start;
logic                           flush;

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
  if (client != WR_STATUS && !(OUT_WRITER && client == WR_OUT)) begin : g_idle
    assign wr_req_valid[client]  = 1'b0;
    assign wr_req[client]        = '0;
    assign wr_beat_valid[client] = 1'b0;
    assign wr_beat[client]       = '0;
  end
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
  .i_occupancy     (OCCUPANCY_W'(VOXELS)),
  .i_stash_high    (5'(STASH_HIGH)),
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
  .i_build_voxels   (OCCUPANCY_W'(VOXELS)),
  .i_build_pages    (17'(PAGES)),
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
  $error("%s: %s", TB_NAME, msg);
endtask

always @(posedge i_clk) begin
  cycle <= cycle + 1;
  if (cycle > RUN_LIMIT) begin
    $error("%s: FAIL, cycle watchdog at %0d cycles", TB_NAME, RUN_LIMIT);
    $finish;
  end
end

// Seed the run and release the reset
task automatic start_test();
  int unsigned seed;
  if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
  repeat (3) @(posedge i_clk);
  i_rst_n <= 1'b1;
  @(posedge i_clk);
endtask

// Give the verdict and end the run
task automatic end_test();
  repeat (10) @(posedge i_clk);
  $display("%s: status word 28 checked against the ports on %0d status writes", TB_NAME,
           status_timing_checks);
  if (status_timing_checks == 0) fail("no status write checked for word 28");
  if (errors == 0) $display("%s: PASS", TB_NAME);
  else $error("%s: FAIL with %0d errors", TB_NAME, errors);
  $finish;
endtask

// ---------------------------------------------------------------- memory
beat_t                      mem            [addr_t];
addr_t                      bad_read = '1;
addr_t                      bad_write = '1;
int unsigned                rd_delay = 0;
addr_t                      rd_addr_q      [     $];
int                         rd_left_q      [     $];
int unsigned                rd_due_q       [     $];
addr_t                      aw_addr_q      [     $];
logic        [AXI_ID_W-1:0] aw_id_q        [     $];
int                         w_beat = 0;
int unsigned                b_due_q        [     $];
logic        [AXI_ID_W-1:0] b_id_q         [     $];
logic        [         1:0] b_resp_q       [     $];

function automatic beat_t mem_beat(addr_t addr);
  return mem.exists(addr) ? mem[addr] : '0;
endfunction

// Take every request at once, answer reads rd_delay cycles after their address and each
// write burst WRITE_DELAY cycles after its last W beat
always @(posedge i_clk) begin
  rvalid   <= 1'b0;
  bvalid_m <= 1'b0;
  if (arvalid) begin
    rd_addr_q.push_back(araddr);
    rd_left_q.push_back(int'(arlen));
    rd_due_q.push_back(cycle + rd_delay);
  end
  if (rd_addr_q.size() != 0 && rd_due_q[0] <= cycle) begin
    rvalid <= 1'b1;
    rdata  <= mem_beat(rd_addr_q[0]);
    rresp  <= (rd_addr_q[0] == bad_read) ? RESP_SLV : RESP_OK;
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
  if (awvalid_m) begin
    aw_addr_q.push_back(awaddr_m);
    aw_id_q.push_back(awid);
  end
  if (wvalid_m) begin
    if (aw_addr_q.size() == 0) begin
      fail("W beat before its address");
    end else begin
      observe_write(aw_addr_q[0] + addr_t'(32 * w_beat), aw_id_q[0], wlast_m);
      mem[aw_addr_q[0]+addr_t'(32*w_beat)] = wdata_m;
      w_beat++;
      if (wlast_m) begin
        b_due_q.push_back(cycle + WRITE_DELAY);
        b_id_q.push_back(aw_id_q[0]);
        b_resp_q.push_back((aw_addr_q[0] == bad_write) ? RESP_SLV : RESP_OK);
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

// ---------------------------------------------------------------- status word 28 at the ports
// Word 28 must be the cycles from the rise of the descriptor fetch's ARVALID to the rise of the
// status write's AWVALID, minus 3. Only the command processor reads here, so every AR is a
// descriptor fetch, and the status write is the only write with ID 0.
logic        arvalid_d = 1'b0;
logic        awvalid_d = 1'b0;
int unsigned fetch_rise = 0;
bit          fetch_seen = 1'b0;
int          status_expect_q[$];
int unsigned status_timing_checks = 0;

always @(posedge i_clk) begin
  arvalid_d <= arvalid && i_rst_n;
  awvalid_d <= awvalid_m && i_rst_n;
  if (!i_rst_n) begin
    fetch_seen = 1'b0;
    status_expect_q.delete();
  end else begin
    if (arvalid && !arvalid_d) begin
      fetch_rise = cycle;
      fetch_seen = 1'b1;
    end
    if (awvalid_m && !awvalid_d) begin
      status_expect_q.push_back((awid == AXI_ID_W'(WR_STATUS) && fetch_seen) ?
                                int'(cycle - fetch_rise) - 3 : -1);
      if (awid == AXI_ID_W'(WR_STATUS)) fetch_seen = 1'b0;
    end
    if (wvalid_m && wlast_m) begin
      if (status_expect_q.size() == 0) begin
        fail("W beat without an AW rise");
      end else begin
        if (status_expect_q[0] >= 0) begin
          status_timing_checks++;
          if (wdata_m[159:128] != 32'(status_expect_q[0]))
            fail($sformatf("status word 28 is %0d, ARVALID to AWVALID minus 3 is %0d",
                           wdata_m[159:128], status_expect_q[0]));
        end
        void'(status_expect_q.pop_front());
      end
    end
  end
end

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
  repeat (ACCESS_GAP) @(posedge i_clk);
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
  repeat (ACCESS_GAP) @(posedge i_clk);
endtask

task automatic expect_reg(logic [11:0] addr, logic [31:0] value, string what);
  logic [31:0] data;
  logic [ 1:0] resp;
  reg_read(addr, data, resp);
  if (data !== value || resp !== RESP_OK)
    fail($sformatf("%s: read %h resp %0d, expected %h", what, data, resp, value));
endtask

// ---------------------------------------------------------------- descriptors
function automatic addr_t desc_addr(int unsigned index);
  return RING + addr_t'(128 * index);
endfunction

task automatic put_desc(int unsigned index, logic [23:0][31:0] words);
  for (int b = 0; b < 4; b++) mem[desc_addr(index)+addr_t'(32*b)] = (b < 3) ? words[8*b+:8] : '0;
endtask

// Wait for the ring head, at most HEAD_LIMIT cycles, then HEAD_GAP cycles more
task automatic wait_head(logic [31:0] head);
  int unsigned waited = 0;
  while (ring_stat.head != head) begin
    @(posedge i_clk);
    if (++waited > HEAD_LIMIT) begin
      fail($sformatf("head did not reach %0d", head));
      return;
    end
  end
  repeat (HEAD_GAP) @(posedge i_clk);
endtask
