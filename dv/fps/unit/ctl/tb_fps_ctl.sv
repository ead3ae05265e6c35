// Tychy-FPS control smoke testbench

module tb_fps_ctl;
  import ty_fps_pkg::*;

  localparam int unsigned TIMEOUT = 200000;
  localparam int unsigned LATENCY = 64;
  localparam longint unsigned IN_BASE = 64'h12_0000_0F00;
  localparam longint unsigned VOX_BASE = 64'h34_0000_0FC0;
  localparam longint unsigned SMP_BASE = 64'h56_0000_0000;
  localparam logic [1:0] SLVERR = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int unsigned errors = 0;
  int unsigned seed;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Register port
  logic                     awvalid = 1'b0;
  logic                     awready;
  logic [  LITE_ADDR_W-1:0] awaddr = '0;
  logic                     wvalid = 1'b0;
  logic                     wready;
  logic [  LITE_DATA_W-1:0] wdata = '0;
  logic [LITE_DATA_W/8-1:0] wstrb = '1;
  logic                     bvalid;
  logic                     bready = 1'b1;
  logic [              1:0] bresp;
  logic                     arvalid = 1'b0;
  logic                     arready;
  logic [  LITE_ADDR_W-1:0] araddr = '0;
  logic                     rvalid;
  logic                     rready = 1'b1;
  logic [  LITE_DATA_W-1:0] rdata;
  logic [              1:0] rresp;
  logic                     irq;

  // Memory master
  logic                     m_arvalid;
  logic                     m_arready;
  logic [     AXI_ID_W-1:0] m_arid;
  logic [   AXI_ADDR_W-1:0] m_araddr;
  logic [    AXI_LEN_W-1:0] m_arlen;
  logic [              2:0] m_arsize;
  logic [              1:0] m_arburst;
  logic                     m_rvalid = 1'b0;
  logic                     m_rready;
  logic [   AXI_DATA_W-1:0] m_rdata = '0;
  logic [              1:0] m_rresp = '0;
  logic                     m_rlast = 1'b0;
  logic                     m_awvalid;
  logic                     m_awready;
  logic [     AXI_ID_W-1:0] m_awid;
  logic [   AXI_ADDR_W-1:0] m_awaddr;
  logic [    AXI_LEN_W-1:0] m_awlen;
  logic [              2:0] m_awsize;
  logic [              1:0] m_awburst;
  logic                     m_wvalid;
  logic                     m_wready;
  logic [   AXI_DATA_W-1:0] m_wdata;
  logic [   AXI_STRB_W-1:0] m_wstrb;
  logic                     m_wlast;
  logic                     m_bvalid = 1'b0;
  logic                     m_bready;
  logic [              1:0] m_bresp = '0;

  ty_fps_top u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_axil_awvalid(awvalid),
      .o_s_axil_awready(awready),
      .i_s_axil_awaddr (awaddr),
      .i_s_axil_awprot (3'd0),
      .i_s_axil_wvalid (wvalid),
      .o_s_axil_wready (wready),
      .i_s_axil_wdata  (wdata),
      .i_s_axil_wstrb  (wstrb),
      .o_s_axil_bvalid (bvalid),
      .i_s_axil_bready (bready),
      .o_s_axil_bresp  (bresp),
      .i_s_axil_arvalid(arvalid),
      .o_s_axil_arready(arready),
      .i_s_axil_araddr (araddr),
      .i_s_axil_arprot (3'd0),
      .o_s_axil_rvalid (rvalid),
      .i_s_axil_rready (rready),
      .o_s_axil_rdata  (rdata),
      .o_s_axil_rresp  (rresp),
      .o_m_axi_arvalid (m_arvalid),
      .i_m_axi_arready (m_arready),
      .o_m_axi_arid    (m_arid),
      .o_m_axi_araddr  (m_araddr),
      .o_m_axi_arlen   (m_arlen),
      .o_m_axi_arsize  (m_arsize),
      .o_m_axi_arburst (m_arburst),
      .i_m_axi_rvalid  (m_rvalid),
      .o_m_axi_rready  (m_rready),
      .i_m_axi_rid     ('0),
      .i_m_axi_rdata   (m_rdata),
      .i_m_axi_rresp   (m_rresp),
      .i_m_axi_rlast   (m_rlast),
      .o_m_axi_awvalid (m_awvalid),
      .i_m_axi_awready (m_awready),
      .o_m_axi_awid    (m_awid),
      .o_m_axi_awaddr  (m_awaddr),
      .o_m_axi_awlen   (m_awlen),
      .o_m_axi_awsize  (m_awsize),
      .o_m_axi_awburst (m_awburst),
      .o_m_axi_wvalid  (m_wvalid),
      .i_m_axi_wready  (m_wready),
      .o_m_axi_wdata   (m_wdata),
      .o_m_axi_wstrb   (m_wstrb),
      .o_m_axi_wlast   (m_wlast),
      .i_m_axi_bvalid  (m_bvalid),
      .o_m_axi_bready  (m_bready),
      .i_m_axi_bid     ('0),
      .i_m_axi_bresp   (m_bresp),
      .o_irq           (irq)
  );

  // Memory: 16-byte words by beat address
  logic [AXI_DATA_W-1:0] mem[longint unsigned];

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    longint unsigned due;
  } burst_t;

  burst_t                rd_queue           [$];
  burst_t                wr_queue           [$];
  longint unsigned       b_due              [$];
  logic            [1:0] b_resp_queue       [$];
  int unsigned           rd_outstanding = 0;
  int unsigned           wr_outstanding = 0;
  int unsigned           ar_count = 0;
  int unsigned           aw_count = 0;
  int unsigned           w_beats = 0;
  bit                    rd_fail = 0;
  bit                    wr_fail = 0;
  int unsigned           ready_pct = 70;

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Check a burst against the rules of the memory master
  function automatic void check_burst(string kind, longint unsigned addr, int unsigned len,
                                      logic [2:0] size, logic [1:0] burst, logic [3:0] id);
    if (len > 15) begin
      $error("FAIL %s burst of %0d beats", kind, len + 1);
      errors++;
    end
    if ((addr % 4096) + 16 * (len + 1) > 4096) begin
      $error("FAIL %s burst at %h of %0d beats crosses 4 KiB", kind, addr, len + 1);
      errors++;
    end
    if (addr % 16 != 0 || size != 3'd4 || burst != 2'b01 || id != 0) begin
      $error("FAIL %s burst at %h size %0d burst %0d id %0d", kind, addr, size, burst, id);
      errors++;
    end
  endfunction

  // AR and AW, with random ready
  always @(posedge clk) begin
    if (!rst_n) begin
      m_arready <= 1'b0;
      m_awready <= 1'b0;
      m_wready  <= 1'b0;
    end else begin
      m_arready <= chance(ready_pct);
      m_awready <= chance(ready_pct);
      m_wready  <= chance(ready_pct);
      if (m_arvalid && m_arready) begin
        check_burst("read", m_araddr, m_arlen, m_arsize, m_arburst, m_arid);
        rd_queue.push_back('{m_araddr, m_arlen + 1, cycle + LATENCY - ($urandom % 8)});
        ar_count++;
        rd_outstanding++;
        if (rd_outstanding > AXI_OUTSTANDING) begin
          $error("FAIL %0d reads outstanding", rd_outstanding);
          errors++;
        end
      end
      if (m_awvalid && m_awready) begin
        check_burst("write", m_awaddr, m_awlen, m_awsize, m_awburst, m_awid);
        wr_queue.push_back('{m_awaddr, m_awlen + 1, 0});
        aw_count++;
        wr_outstanding++;
        if (wr_outstanding > AXI_OUTSTANDING) begin
          $error("FAIL %0d writes outstanding", wr_outstanding);
          errors++;
        end
      end
    end
  end

  // R beats in order, each burst after its latency
  int unsigned rd_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rvalid <= 1'b0;
      rd_queue.delete();
      rd_outstanding = 0;
      rd_beat = 0;
    end else begin
      if (m_rvalid && !m_rready) begin
        $error("FAIL rready low out of reset");
        errors++;
      end
      m_rvalid <= 1'b0;
      if (rd_queue.size() != 0 && rd_queue[0].due <= cycle) begin
        longint unsigned addr;
        addr = rd_queue[0].addr + 16 * rd_beat;
        m_rvalid <= 1'b1;
        m_rdata  <= mem.exists(addr) ? mem[addr] : '0;
        m_rresp  <= rd_fail ? SLVERR : 2'b00;
        m_rlast  <= (rd_beat + 1 == rd_queue[0].beats);
        if (rd_beat + 1 == rd_queue[0].beats) begin
          void'(rd_queue.pop_front());
          rd_outstanding--;
          rd_beat = 0;
        end else begin
          rd_beat++;
        end
      end
    end
  end

  // W beats into memory, B after a delay
  int unsigned wr_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_queue.delete();
      b_due.delete();
      b_resp_queue.delete();
      m_bvalid <= 1'b0;
      wr_outstanding = 0;
      wr_beat = 0;
    end else begin
      if (m_wvalid && m_wready) begin
        if (wr_queue.size() == 0) begin
          $error("FAIL W beat before its AW");
          errors++;
        end else begin
          mem[wr_queue[0].addr+16*wr_beat] = m_wdata;
          w_beats++;
          if (m_wstrb != '1) begin
            $error("FAIL write strobes %h", m_wstrb);
            errors++;
          end
          if (m_wlast != (wr_beat + 1 == wr_queue[0].beats)) begin
            $error("FAIL wlast at beat %0d of %0d", wr_beat, wr_queue[0].beats);
            errors++;
          end
          if (wr_beat + 1 == wr_queue[0].beats) begin
            void'(wr_queue.pop_front());
            b_due.push_back(cycle + 1 + ($urandom % LATENCY));
            b_resp_queue.push_back(wr_fail ? SLVERR : 2'b00);
            wr_beat = 0;
          end else begin
            wr_beat++;
          end
        end
      end
      if (m_bvalid && !m_bready) begin
        $error("FAIL bready low out of reset");
        errors++;
      end
      m_bvalid <= 1'b0;
      if (b_due.size() != 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        m_bvalid <= 1'b1;
        m_bresp  <= b_resp_queue.pop_front();
        wr_outstanding--;
      end
    end
  end

  // Register access
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = '1;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    while (!bvalid) @(negedge clk);
    resp = bresp;
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    reg_write(addr, data, resp);
    if (resp != LITE_OKAY) begin
      $error("FAIL write %h answered %0d", addr, resp);
      errors++;
    end
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_read(addr, data, resp);
    if ((data & mask) !== (value & mask) || resp != LITE_OKAY) begin
      $error("FAIL %s: register %h reads %h (%0d), expected %h", what, addr, data, resp, value);
      errors++;
    end
  endtask

  task automatic wait_idle(input int unsigned limit);
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned polls = 0;
    do begin
      reg_read(REG_STATUS, data, resp);
      polls++;
      if (polls > limit) begin
        $error("FAIL job still busy after %0d polls, STATUS %h", polls, data);
        errors++;
        $finish;
      end
    end while (data[0]);
  endtask

  task automatic wait_clear(input int unsigned limit);
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned polls = 0;
    do begin
      reg_read(REG_STATUS, data, resp);
      polls++;
      if (polls > limit) begin
        $error("FAIL table clear still running after %0d polls", polls);
        errors++;
        $finish;
      end
    end while (data[1]);
  endtask

  // Points and jobs
  function automatic void put_point(longint unsigned base, int unsigned stride, int unsigned index,
                                    int x, int y, int z);
    longint unsigned                  addr = base + stride * index;
    longint unsigned                  word = addr & ~64'hF;
    int unsigned                      byte_lsb = 8 * int'(addr % 16);
    logic            [AXI_DATA_W-1:0] data = mem.exists(word) ? mem[word] : '0;
    data[byte_lsb+:48] = {16'(z), 16'(y), 16'(x)};
    mem[word] = data;
  endfunction

  task automatic set_job(input int unsigned mode, input bit mean, input int unsigned edge_exp,
                         input int unsigned stride, input int unsigned count,
                         input int unsigned start_index, input int unsigned samples);
    write_ok(REG_MODE, mode | (mean << 4) | (edge_exp << 8) | (stride << 16));
    write_ok(REG_COUNT, count);
    write_ok(REG_START_INDEX, start_index);
    write_ok(REG_SAMPLES, samples);
    write_ok(REG_IN_ADDR_LO, IN_BASE[31:0]);
    write_ok(REG_IN_ADDR_HI, 32'(IN_BASE[39:32]));
    write_ok(REG_VOX_ADDR_LO, VOX_BASE[31:0]);
    write_ok(REG_VOX_ADDR_HI, 32'(VOX_BASE[39:32]));
    write_ok(REG_SMP_ADDR_LO, SMP_BASE[31:0]);
    write_ok(REG_SMP_ADDR_HI, 32'(SMP_BASE[39:32]));
  endtask

  function automatic logic [127:0] record(int x, int y, int z, int unsigned word2,
                                          int unsigned word3);
    return {32'(word3), 32'(word2), 16'd0, 16'(z), 16'(y), 16'(x)};
  endfunction

  task automatic expect_record(input longint unsigned addr, input logic [127:0] value,
                               input string what);
    if (!mem.exists(addr) || mem[addr] !== value) begin
      $error("FAIL %s: record at %h is %h, expected %h", what, addr, mem.exists(addr
             ) ? mem[addr] : 'x, value);
      errors++;
    end
  endtask

  // Five points shared by the directed jobs
  task automatic load_five(input int unsigned stride);
    mem.delete();
    put_point(IN_BASE, stride, 0, 0, 0, 0);
    put_point(IN_BASE, stride, 1, 1, 2, 3);
    put_point(IN_BASE, stride, 2, 4, 0, 0);
    put_point(IN_BASE, stride, 3, -1, 0, 0);
    put_point(IN_BASE, stride, 4, 2, 2, 2);
  endtask

  // Count memory requests while a job runs
  int unsigned ar_before;
  int unsigned aw_before;
  int unsigned busy_cycles;

  always @(posedge clk) begin
    if (u_dut.busy) busy_cycles++;
  end

  initial begin
    logic [31:0] data;
    logic [ 1:0] resp;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (4) @(posedge clk);
    if (m_arvalid || m_awvalid || m_wvalid || m_rready || m_bready || awready || wready ||
        arready || bvalid || rvalid || irq) begin
      $error("FAIL a valid or ready output is high in reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;

    // Reset values and the map
    $display("tb_fps_ctl: reset values");
    expect_reg(REG_ID, BLOCK_ID, "ID");
    expect_reg(REG_STATUS, 32'h2, "STATUS after reset");
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_reg(REG_COUNT, 0, "COUNT");
    reg_read(12'h048, data, resp);
    if (resp != LITE_SLVERR || data != 0) begin
      $error("FAIL unmapped read answered %0d with %h", resp, data);
      errors++;
    end
    reg_write(12'h014, 1, resp);
    if (resp != LITE_SLVERR) begin
      $error("FAIL unmapped write answered %0d", resp);
      errors++;
    end
    write_ok(REG_ID, 0);
    expect_reg(REG_ID, BLOCK_ID, "ID after a write");
    write_ok(REG_IRQ_ENABLE, 3);
    expect_reg(REG_IRQ_ENABLE, 3, "IRQ_ENABLE");
    wait_clear(10000);
    expect_reg(REG_STATUS, 32'h0, "STATUS after the clear");

    // A bad job touches no memory and ends at once
    $display("tb_fps_ctl: bad job");
    set_job(1, 0, 0, 8, 0, 0, 1);
    ar_before   = ar_count;
    busy_cycles = 0;
    write_ok(REG_CTRL, 1);
    wait_idle(100);
    if (busy_cycles > 4 || ar_count != ar_before) begin
      $error("FAIL bad job busy %0d cycles with %0d reads", busy_cycles, ar_count - ar_before);
      errors++;
    end
    expect_reg(REG_STATUS, 32'h100, "STATUS after BAD_JOB", ~32'h2);
    expect_reg(REG_IRQ_STATUS, 2, "IRQ_STATUS after BAD_JOB");
    if (!irq) begin
      $error("FAIL no interrupt after BAD_JOB");
      errors++;
    end
    write_ok(REG_IRQ_STATUS, 2);
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS cleared");

    // SAMPLE: exact distances by hand
    $display("tb_fps_ctl: sample job");
    load_five(8);
    put_point(IN_BASE, 8, 1, 1, 0, 0);
    put_point(IN_BASE, 8, 2, 10, 0, 0);
    put_point(IN_BASE, 8, 3, 3, 4, 0);
    put_point(IN_BASE, 8, 4, 10, 1, 0);
    set_job(1, 0, 0, 8, 5, 0, 3);
    write_ok(REG_CTRL, 1);
    reg_write(REG_CTRL, 1, resp);
    if (resp != LITE_SLVERR) begin
      $error("FAIL START while busy answered %0d", resp);
      errors++;
    end
    reg_write(REG_COUNT, 7, resp);
    if (resp != LITE_SLVERR) begin
      $error("FAIL job write while busy answered %0d", resp);
      errors++;
    end
    wait_idle(10000);
    expect_reg(REG_STATUS, 32'h0, "STATUS after SAMPLE");
    expect_reg(REG_COUNT, 5, "COUNT kept");
    expect_reg(REG_RES_SAMPLES, 3, "RES_SAMPLES");
    expect_reg(REG_RES_VOXELS, 0, "RES_VOXELS");
    expect_reg(REG_IRQ_STATUS, 1, "DONE");
    expect_reg(REG_COUNTERS + 4 * CNT_POINTS, 5, "CNT_POINTS");
    expect_reg(REG_COUNTERS + 4 * CNT_RD_BEATS, 3, "CNT_RD_BEATS");
    expect_reg(REG_COUNTERS + 4 * CNT_WR_BEATS, 3, "CNT_WR_BEATS");
    expect_record(SMP_BASE, record(0, 0, 0, 0, 32'hFFFF_FFFF), "sample 0");
    expect_record(SMP_BASE + 16, record(10, 1, 0, 4, 101), "sample 1");
    expect_record(SMP_BASE + 32, record(3, 4, 0, 3, 25), "sample 2");
    write_ok(REG_IRQ_STATUS, 3);

    // VOXEL, MEAN, E = 2, at 16-byte stride
    $display("tb_fps_ctl: voxel job");
    load_five(16);
    set_job(0, 1, 2, 16, 5, 0, 0);
    write_ok(REG_CTRL, 1);
    wait_idle(20000);
    expect_reg(REG_STATUS, 32'h0, "STATUS after VOXEL", ~32'h2);
    expect_reg(REG_RES_VOXELS, 3, "RES_VOXELS");
    expect_reg(REG_RES_SAMPLES, 0, "RES_SAMPLES of VOXEL");
    expect_reg(REG_COUNTERS + 4 * CNT_RD_BEATS, 5, "CNT_RD_BEATS at 16-byte stride");
    expect_record(VOX_BASE, record(1, 1, 2, 3, 0), "voxel 0");
    expect_record(VOX_BASE + 16, record(4, 0, 0, 1, 2), "voxel 1");
    expect_record(VOX_BASE + 32, record(-1, 0, 0, 1, 3), "voxel 2");

    // VOXEL_SAMPLE with M above V
    $display("tb_fps_ctl: voxel and sample job");
    set_job(2, 1, 2, 16, 5, 2, 5);
    write_ok(REG_CTRL, 1);
    wait_idle(20000);
    expect_reg(REG_STATUS, 32'h0, "STATUS after VOXEL_SAMPLE", ~32'h2);
    expect_reg(REG_RES_VOXELS, 3, "RES_VOXELS");
    expect_reg(REG_RES_SAMPLES, 3, "RES_SAMPLES short");
    expect_reg(REG_RES_FLAGS, 1, "SHORT");
    expect_record(SMP_BASE, record(4, 0, 0, 1, 32'hFFFF_FFFF), "short sample 0");
    expect_record(SMP_BASE + 16, record(-1, 0, 0, 2, 25), "short sample 1");
    expect_record(SMP_BASE + 32, record(1, 1, 2, 0, 9), "short sample 2");

    // A read error ends the job with no record written
    $display("tb_fps_ctl: read error");
    rd_fail   = 1;
    aw_before = aw_count;
    set_job(0, 0, 0, 8, 5, 0, 0);
    write_ok(REG_CTRL, 1);
    wait_idle(20000);
    rd_fail = 0;
    expect_reg(REG_STATUS, 32'h300, "STATUS after a read error", ~32'h2);
    expect_reg(REG_RES_VOXELS, 0, "RES_VOXELS after an error");
    if (aw_count != aw_before) begin
      $error("FAIL a job with a read error wrote");
      errors++;
    end

    // A write error
    $display("tb_fps_ctl: write error");
    wr_fail = 1;
    set_job(1, 0, 0, 8, 5, 0, 5);
    write_ok(REG_CTRL, 1);
    wait_idle(20000);
    wr_fail = 0;
    expect_reg(REG_STATUS, 32'h400, "STATUS after a write error", ~32'h2);

    // Abort a long job, then run a large one to its end
    $display("tb_fps_ctl: abort");
    mem.delete();
    for (int point = 0; point < 4000; point++) begin
      put_point(IN_BASE, 8, point, point % 200, point / 200, 7);
    end
    set_job(0, 0, 0, 8, 4000, 0, 0);
    write_ok(REG_CTRL, 1);
    repeat (300) @(posedge clk);
    write_ok(REG_CTRL, 2);
    wait_idle(20000);
    expect_reg(REG_STATUS, 32'h4, "STATUS after ABORT", ~32'h2);
    write_ok(REG_IRQ_STATUS, 3);
    write_ok(REG_CTRL, 2);
    expect_reg(REG_STATUS, 32'h4, "ABORT while idle", ~32'h2);

    $display("tb_fps_ctl: voxel rate");
    ready_pct = 100;
    set_job(0, 0, 0, 8, 4000, 0, 0);
    write_ok(REG_CTRL, 1);
    wait_idle(50000);
    expect_reg(REG_STATUS, 32'h0, "STATUS after the long job", ~32'h2);
    expect_reg(REG_RES_VOXELS, 4000, "RES_VOXELS of the long job");
    reg_read(REG_COUNTERS + 4 * CNT_READ, data, resp);
    $display("tb_fps_ctl: 4000 points, CNT_READ %0d, %0.3f points a cycle", data,
             4000.0 / real'(data));
    expect_record(VOX_BASE + 16 * 3999, record(199, 19, 7, 1, 3999), "last voxel");
    reg_read(REG_COUNTERS + 4 * CNT_FINISH, data, resp);
    $display("tb_fps_ctl: 4000 voxels, CNT_FINISH %0d", data);
    if (data > 4000 + 64) begin
      $error("FAIL finish pass of 4000 voxels took %0d cycles", data);
      errors++;
    end
    expect_reg(REG_COUNTERS + 4 * CNT_WR_BEATS, 4000, "CNT_WR_BEATS of the long job");
    expect_reg(REG_COUNTERS + 4 * CNT_RD_BEATS, 2000, "CNT_RD_BEATS of the long job");

    // Reset in mid-read, then a register access in the first cycle after it
    $display("tb_fps_ctl: reset in mid-job");
    set_job(0, 0, 0, 8, 4000, 0, 0);
    write_ok(REG_CTRL, 1);
    repeat (200 + $urandom % 200) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (m_arvalid || m_awvalid || m_wvalid || m_rready || m_bready || irq) begin
      $error("FAIL a valid or ready output is high in reset");
      errors++;
    end
    rst_n   = 1'b1;
    arvalid = 1'b1;
    araddr  = REG_COUNT;
    @(posedge clk);
    if (!arready) begin
      $error("FAIL no register access in the first cycle after reset");
      errors++;
    end
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    if (rdata != 0) begin
      $error("FAIL COUNT reads %h after reset", rdata);
      errors++;
    end
    expect_reg(REG_STATUS, 32'h2, "STATUS after reset in mid-job");

    // The same sample job again, from the clean state
    load_five(8);
    put_point(IN_BASE, 8, 1, 1, 0, 0);
    put_point(IN_BASE, 8, 2, 10, 0, 0);
    put_point(IN_BASE, 8, 3, 3, 4, 0);
    put_point(IN_BASE, 8, 4, 10, 1, 0);
    set_job(1, 0, 0, 8, 5, 0, 3);
    write_ok(REG_CTRL, 1);
    wait_idle(10000);
    expect_reg(REG_STATUS, 32'h0, "STATUS after SAMPLE after reset", ~32'h2);
    expect_reg(REG_RES_SAMPLES, 3, "RES_SAMPLES after reset");
    expect_record(SMP_BASE + 16, record(10, 1, 0, 4, 101), "sample 1 after reset");
    expect_record(SMP_BASE + 32, record(3, 4, 0, 3, 25), "sample 2 after reset");

    if (errors == 0) $display("tb_fps_ctl: PASS");
    else $display("tb_fps_ctl: FAIL with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (TIMEOUT * 20) @(posedge clk);
    $display("tb_fps_ctl: FAIL watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
