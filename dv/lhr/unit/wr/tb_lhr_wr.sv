// Registers and ring writer testbench

module tb_lhr_wr;
  import ty_lhr_pkg::*;

  localparam logic [AXI_ADDR_W-1:0] RING_BASE = 40'h12_3456_7000;
  localparam int unsigned RING_LOG2 = 8;
  localparam int unsigned RING_SLOTS = 1 << RING_LOG2;
  localparam int unsigned WIDE_RING_LOG2 = 10;
  localparam int unsigned TIMEOUT = 400000;

  // Slots of the ring in use
  int unsigned ring_slots = RING_SLOTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int unsigned                     seed;
  int unsigned                     errors = 0;

  // Register port
  logic                            awvalid = 1'b0;
  logic                            awready;
  logic        [  LITE_ADDR_W-1:0] awaddr;
  logic                            wvalid = 1'b0;
  logic                            wready;
  logic        [  LITE_DATA_W-1:0] wdata;
  logic        [LITE_DATA_W/8-1:0] wstrb;
  logic                            bvalid;
  logic                            bready = 1'b0;
  logic        [              1:0] bresp;
  logic                            arvalid = 1'b0;
  logic                            arready;
  logic        [  LITE_ADDR_W-1:0] araddr;
  logic                            rvalid;
  logic                            rready = 1'b0;
  logic        [  LITE_DATA_W-1:0] rdata;
  logic        [              1:0] rresp;
  logic                            irq;

  // Units around the registers
  cfg_t                            cfg;
  logic                            enable;
  logic                            start;
  logic                            stop;
  logic                            halted;
  logic        [ RING_INDEX_W-1:0] rd_index;
  logic                            clearing = 1'b0;
  logic                            busy = 1'b0;
  cnt_evt_t                        cnt;
  cnt_evt_t                        wr_cnt;
  cnt_evt_t                        unit_cnt = '0;
  wr_stat_t                        wr_stat;

  // Records and the memory master
  logic                            rec_valid = 1'b0;
  logic                            rec_ready;
  rec_t                            rec;
  logic                            m_awvalid;
  logic                            m_awready = 1'b0;
  logic        [     AXI_ID_W-1:0] m_awid;
  logic        [   AXI_ADDR_W-1:0] m_awaddr;
  logic        [    AXI_LEN_W-1:0] m_awlen;
  logic        [              2:0] m_awsize;
  logic        [              1:0] m_awburst;
  logic                            m_wvalid;
  logic                            m_wready = 1'b0;
  logic        [   AXI_DATA_W-1:0] m_wdata;
  logic        [   AXI_STRB_W-1:0] m_wstrb;
  logic                            m_wlast;
  logic                            m_bvalid = 1'b0;
  logic                            m_bready;
  logic        [              1:0] m_bresp = RESP_OKAY;

  assign cnt = unit_cnt | wr_cnt;

  ty_lhr_regs u_regs (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_axil_awvalid(awvalid),
      .o_s_axil_awready(awready),
      .i_s_axil_awaddr (awaddr),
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
      .o_s_axil_rvalid (rvalid),
      .i_s_axil_rready (rready),
      .o_s_axil_rdata  (rdata),
      .o_s_axil_rresp  (rresp),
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
      .o_irq           (irq)
  );

  ty_lhr_wr u_wr (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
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
      .o_m_axi_awvalid(m_awvalid),
      .i_m_axi_awready(m_awready),
      .o_m_axi_awid   (m_awid),
      .o_m_axi_awaddr (m_awaddr),
      .o_m_axi_awlen  (m_awlen),
      .o_m_axi_awsize (m_awsize),
      .o_m_axi_awburst(m_awburst),
      .o_m_axi_wvalid (m_wvalid),
      .i_m_axi_wready (m_wready),
      .o_m_axi_wdata  (m_wdata),
      .o_m_axi_wstrb  (m_wstrb),
      .o_m_axi_wlast  (m_wlast),
      .i_m_axi_bvalid (m_bvalid),
      .o_m_axi_bready (m_bready),
      .i_m_axi_bresp  (m_bresp)
  );

  task automatic fail(string message);
    errors++;
    $error("tb_lhr_wr: %s", message);
    if (errors > 20) $fatal(1, "tb_lhr_wr: too many errors");
  endtask

  // Register access, AW and W together or either first
  task automatic reg_write(logic [LITE_ADDR_W-1:0] addr, logic [31:0] data, output logic [1:0] resp,
                           input logic [3:0] strb = 4'hF);
    int unsigned order;
    bit          aw_done;
    bit          w_done;
    order   = $urandom_range(0, 2);
    aw_done = 1'b0;
    w_done  = 1'b0;
    @(negedge clk);
    awaddr  = addr;
    wdata   = data;
    wstrb   = strb;
    awvalid = (order != 2);
    wvalid  = (order != 1);
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) aw_done = 1'b1;
      if (wvalid && wready) w_done = 1'b1;
      @(negedge clk);
      awvalid = !aw_done;
      wvalid  = !w_done;
    end
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic reg_read(logic [LITE_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_write(logic [LITE_ADDR_W-1:0] addr, logic [31:0] data, logic [1:0] expected,
                              input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    reg_write(addr, data, resp, strb);
    if (resp !== expected)
      fail($sformatf("write 0x%03h: response %0d, expected %0d", addr, resp, expected));
  endtask

  task automatic expect_read(logic [LITE_ADDR_W-1:0] addr, logic [31:0] expected,
                             logic [1:0] expected_resp = RESP_OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_read(addr, data, resp);
    if (resp !== expected_resp || data !== expected) begin
      fail($sformatf(
           "read 0x%03h: 0x%08h response %0d, expected 0x%08h response %0d",
           addr,
           data,
           resp,
           expected,
           expected_resp
           ));
    end
  endtask

  // Memory: beats by 8-byte address, the bursts awaiting W and B
  logic        [  AXI_DATA_W-1:0] mem                [logic [AXI_ADDR_W-4:0]];
  logic        [  AXI_ADDR_W-1:0] aw_queue           [$];
  int unsigned                    len_queue          [$];
  int unsigned                    b_delay            [$];
  int unsigned                    b_records          [$];
  int unsigned                    okay_records = 0;
  int unsigned                    bursts_taken = 0;
  int unsigned                    bursts_done = 0;
  int                             error_burst = -1;
  int unsigned                    outstanding = 0;
  int unsigned                    stall_percent = 30;
  logic        [RING_INDEX_W-1:0] sw_rd = '0;
  logic        [RING_INDEX_W-1:0] slot_issued = '0;

  // AW, then W, then B in order
  always @(negedge clk) begin
    m_awready <= ($urandom_range(0, 99) >= stall_percent);
    m_wready  <= ($urandom_range(0, 99) >= stall_percent);
  end

  // Burst size: short only for a column record, the room or a 4 KiB boundary
  logic                           awvalid_prev = 1'b0;
  logic        [RING_INDEX_W-1:0] rd_prev = '0;
  int unsigned                    short_bursts = 0;

  always @(posedge clk) begin
    if (rst_n && m_awvalid && !awvalid_prev) begin
      int unsigned records;
      int unsigned room;
      bit          column;
      records = (int'(m_awlen) + 1) / 2;
      room    = ring_slots - int'(slot_issued - rd_prev);
      column  = 1'b0;
      for (int k = 0; k < records; k++) begin
        if (slot_issued + k < expected.size()) column |= expected[slot_issued+k].column;
      end
      if (records > room) fail($sformatf("burst of %0d with room %0d", records, room));
      if (records < BURST_RECORDS) begin
        short_bursts++;
        if (!column && records != room && ((m_awaddr[11:0] + 16 * records) % 4096 != 0)) begin
          fail($sformatf(
               "short burst of %0d records with room %0d and no column record", records, room));
        end
      end
    end
    awvalid_prev <= rst_n && m_awvalid;
    rd_prev      <= rd_index;
  end

  int unsigned w_beat = 0;
  always @(posedge clk) begin
    if (rst_n && m_awvalid && m_awready) begin
      int unsigned records;
      records = (int'(m_awlen) + 1) / 2;
      if (m_awlen[0] !== 1'b1 || records > BURST_RECORDS) fail($sformatf("awlen %0d", m_awlen));
      if (m_awsize !== 3'd3 || m_awburst !== 2'b01 || m_awid !== '0) fail("AW fields");
      if (int'(m_awaddr[11:0]) + 8 * (int'(m_awlen) + 1) > 4096) fail("burst crosses 4 KiB");
      if (m_awaddr < RING_BASE || m_awaddr >= RING_BASE + 16 * ring_slots) fail("burst off ring");
      if (m_awaddr[3:0] !== 4'd0) fail("burst not at a slot");
      if ((m_awaddr - RING_BASE) / 16 != slot_issued % ring_slots) begin
        fail(
            $sformatf(
            "burst at slot %0d, expected %0d", (m_awaddr - RING_BASE) / 16, slot_issued % ring_slots
            ));
      end
      slot_issued += records;
      if (slot_issued - sw_rd > ring_slots) fail("burst overruns the reader");
      aw_queue.push_back(m_awaddr);
      len_queue.push_back(int'(m_awlen) + 1);
      outstanding++;
      if (outstanding > AXI_OUTSTANDING) fail("more than four bursts outstanding");
      bursts_taken++;
    end
    if (rst_n && m_wvalid && m_wready) begin
      if (aw_queue.size() == 0) fail("W before its AW");
      else begin
        if (m_wstrb !== '1) fail("partial strobes");
        mem[(aw_queue[0]>>3)+w_beat] = m_wdata;
        w_beat++;
        if ((w_beat == len_queue[0]) !== m_wlast) fail("wlast misplaced");
        if (m_wlast) begin
          b_delay.push_back($urandom_range(1, 40));
          b_records.push_back(len_queue[0] / 2);
          void'(aw_queue.pop_front());
          void'(len_queue.pop_front());
          w_beat = 0;
        end
      end
    end
  end

  // Responses after a random delay, in order
  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        m_bvalid = 1'b0;
        b_delay.delete();
        continue;
      end
      if (m_bvalid && m_bready) begin
        m_bvalid = 1'b0;
        outstanding--;
      end
      if (!m_bvalid && b_delay.size() != 0) begin
        if (b_delay[0] > 0) b_delay[0]--;
        else begin
          void'(b_delay.pop_front());
          m_bresp = (int'(bursts_done) == error_burst) ? RESP_SLVERR : RESP_OKAY;
          if (error_burst < 0 || int'(bursts_done) < error_burst) okay_records += b_records[0];
          void'(b_records.pop_front());
          m_bvalid = 1'b1;
          bursts_done++;
        end
      end
    end
  end

  // Records: the expected stream, one column record in about six
  rec_t        expected          [$];
  int unsigned pushed = 0;
  bit          source_on = 1'b0;
  bit          one_column = 1'b0;
  bit          forced = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else begin
      if (rec_valid && rec_ready) begin
        expected.push_back(rec);
        pushed++;
      end
      // The source stops at once when it is turned off, except for a forced record
      if (!rec_valid || rec_ready || (!source_on && !forced)) begin
        rec_valid <= 1'b0;
        forced    <= one_column;
        if (one_column) begin
          rec_valid  <= 1'b1;
          rec.data   <= {$urandom(), $urandom(), $urandom(), $urandom()};
          rec.column <= 1'b1;
          one_column <= 1'b0;
        end else if (source_on && $urandom_range(0, 3) != 0) begin
          rec_valid  <= 1'b1;
          rec.data   <= {$urandom(), $urandom(), $urandom(), $urandom()};
          rec.column <= ($urandom_range(0, 5) == 0);
        end
      end
    end
  end

  // Check every published slot and hand it back
  task automatic drain(int unsigned limit, bit stall);
    logic [31:0] wr;
    logic [1:0] resp;
    int unsigned polls = 0;
    while (sw_rd < limit && polls < 20000) begin
      reg_read(REG_RING_WR, wr, resp);
      polls++;
      if (stall && $urandom_range(0, 3) == 0) repeat (800) @(negedge clk);
      while (sw_rd != wr) begin
        logic [AXI_ADDR_W-1:0] addr;
        rec_t                  want;
        addr = RING_BASE + 16 * (sw_rd % ring_slots);
        want = expected[sw_rd];
        if (!mem.exists(
                addr >> 3
            ) || !mem.exists(
                (addr >> 3) + 1
            ) || {mem[(addr>>3)+1], mem[addr>>3]} !== want.data) begin
          fail($sformatf("slot %0d does not hold record %0d", sw_rd % ring_slots, sw_rd));
        end
        sw_rd++;
      end
      expect_write(REG_RING_RD, sw_rd, RESP_OKAY);
    end
  endtask

  task automatic wait_idle();
    logic [31:0] status;
    logic [1:0] resp;
    int unsigned polls = 0;
    do begin
      reg_read(REG_STATUS, status, resp);
      polls++;
    end while (status[0] && polls < 10000);
    if (status[0]) fail("BUSY never cleared");
  endtask

  // Cycle watchdog
  initial begin
    repeat (TIMEOUT) @(posedge clk);
    $fatal(1, "tb_lhr_wr: FAIL, watchdog after %0d cycles", TIMEOUT);
  end

  initial begin
    logic [31:0] data;
    logic [ 1:0] resp;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Reset values and the map
    $display("tb_lhr_wr: reset values and decode");
    expect_read(REG_ID, BLOCK_ID);
    expect_read(REG_CHAN_ENABLE, 32'h0000_FFFF);
    expect_read(REG_NUM_RETURNS, 32'd4);
    expect_read(REG_RING_SIZE, 32'd8);
    expect_read(REG_STATUS, 32'd0);
    expect_read(12'h018, 32'd0, RESP_SLVERR);
    expect_read(12'h0A4, 32'd0, RESP_SLVERR);
    expect_write(12'h018, 32'hFFFF_FFFF, RESP_SLVERR);
    expect_write(12'h200, 32'hFFFF_FFFF, RESP_SLVERR);
    expect_write(REG_ID, 32'h0, RESP_OKAY);
    expect_read(REG_ID, BLOCK_ID);

    // Illegal values and byte strobes
    $display("tb_lhr_wr: illegal values and strobes");
    expect_write(REG_NUM_RETURNS, 32'd0, RESP_SLVERR);
    expect_write(REG_NUM_RETURNS, 32'd5, RESP_SLVERR);
    expect_write(REG_NUM_RETURNS, 32'h0000_0102, RESP_OKAY);
    expect_read(REG_NUM_RETURNS, 32'd2);
    expect_write(REG_RING_SIZE, 32'd7, RESP_SLVERR);
    expect_write(REG_RING_SIZE, 32'd21, RESP_SLVERR);
    expect_write(REG_RING_SIZE, 32'd20, RESP_OKAY);
    expect_read(REG_RING_SIZE, 32'd20);
    expect_write(REG_WEIGHT_LO, 32'h4433_2211, RESP_OKAY);
    expect_write(REG_WEIGHT_LO, 32'hAABB_CCDD, RESP_OKAY, 4'b0101);
    expect_read(REG_WEIGHT_LO, 32'h44BB_22DD);
    expect_write(REG_CHAN_TABLE + 16 * 5 + 4, 32'hFFFF_FFFF, RESP_OKAY);
    expect_read(REG_CHAN_TABLE + 16 * 5 + 4, 32'h0000_0FFF);
    expect_write(REG_CHAN_TABLE + 16 * 15 + 12, 32'h1234_8001, RESP_OKAY, 4'b0010);
    expect_read(REG_CHAN_TABLE + 16 * 15 + 12, 32'h0000_8000);

    // Ring of 256 slots
    expect_write(REG_RING_BASE_LO, 32'(RING_BASE[31:0]) | 32'hFFF, RESP_OKAY);
    expect_write(REG_RING_BASE_HI, 32'(RING_BASE[39:32]), RESP_OKAY);
    expect_write(REG_RING_SIZE, RING_LOG2, RESP_OKAY);
    expect_read(REG_RING_BASE_LO, 32'(RING_BASE[31:0]));
    expect_write(REG_IRQ_ENABLE, 32'h7, RESP_OKAY);

    // Run records through the ring, the reader stalling now and then
    $display("tb_lhr_wr: records through a ring of %0d slots", ring_slots);
    expect_write(REG_CTRL, 32'd1, RESP_OKAY);
    expect_write(REG_GATE_START, 32'd5, RESP_SLVERR);
    expect_read(REG_GATE_START, 32'd0);
    source_on = 1'b1;
    drain(1500, 1'b1);
    source_on = 1'b0;
    repeat (2) @(negedge clk);

    // A column record flushes the tail
    one_column = 1'b1;
    repeat (3) @(negedge clk);
    while (rec_valid) @(negedge clk);
    drain(pushed, 1'b0);
    if (sw_rd != pushed) begin
      fail($sformatf("published %0d of %0d records", sw_rd, pushed));
    end
    reg_read(REG_IRQ_STATUS, data, resp);
    if (!data[0] || !irq) fail("COL_DONE not set");
    expect_write(REG_IRQ_STATUS, 32'h1, RESP_OKAY);
    expect_read(REG_IRQ_STATUS, 32'h0);
    reg_read(REG_COUNTERS + 4 * CNT_RING_WAIT, data, resp);
    $display("tb_lhr_wr: %0d records published, %0d ring-wait cycles, %0d short bursts", sw_rd,
             data, short_bursts);
    if (data == 0) fail("RING_WAIT never counted");
    expect_write(REG_CTRL, 32'h2 | 32'h1, RESP_OKAY);
    expect_read(REG_COUNTERS + 4 * CNT_RING_WAIT, 32'd0);

    // Stop with records waiting and bursts in flight, then start again
    $display("tb_lhr_wr: stop mid-stream");
    source_on = 1'b1;
    repeat (300) @(negedge clk);
    expect_write(REG_CTRL, 32'd0, RESP_OKAY);
    source_on = 1'b0;
    wait_idle();
    reg_read(REG_RING_WR, data, resp);
    if (data > pushed) fail("RING_WR past the records taken");
    drain(data, 1'b0);
    expect_write(REG_CTRL, 32'd1, RESP_OKAY);
    expect_read(REG_RING_WR, 32'd0);
    expect_read(REG_RING_RD, 32'd0);
    expected.delete();
    okay_records = 0;
    pushed       = 0;
    sw_rd        = '0;
    slot_issued  = '0;

    // A bus error freezes the index and halts
    $display("tb_lhr_wr: bus error");
    error_burst = int'(bursts_done) + 5;
    source_on   = 1'b1;
    do reg_read(REG_STATUS, data, resp); while (!data[2]);
    if (data[5:4] !== RESP_SLVERR) fail("ERR_RESP");
    reg_read(REG_IRQ_STATUS, data, resp);
    if (!data[2]) fail("ERROR interrupt not set");
    begin
      logic [31:0] err_index;
      logic [31:0] wr_index;
      reg_read(REG_ERR_INDEX, err_index, resp);
      if (err_index != okay_records) begin
        fail($sformatf("ERR_INDEX %0d, expected %0d", err_index, okay_records));
      end
      repeat (500) @(negedge clk);
      reg_read(REG_RING_WR, wr_index, resp);
      if (wr_index != err_index) fail("RING_WR moved after the error");
      drain(wr_index, 1'b0);
      $display("tb_lhr_wr: error at index %0d", err_index);
    end
    expect_write(REG_CTRL, 32'd1, RESP_OKAY);
    expect_write(REG_CTRL, 32'd0, RESP_OKAY);
    source_on = 1'b0;
    wait_idle();
    expect_write(REG_CTRL, 32'd1, RESP_OKAY);
    expect_read(REG_STATUS, 32'd0);
    expect_read(REG_ERR_INDEX, 32'd0);

    // Ring of four 4 KiB pages, so the slot index carries into the page of the address
    $display("tb_lhr_wr: records through a ring of %0d slots", 1 << WIDE_RING_LOG2);
    expect_write(REG_CTRL, 32'd0, RESP_OKAY);
    wait_idle();
    expect_write(REG_RING_SIZE, WIDE_RING_LOG2, RESP_OKAY);
    expect_write(REG_CTRL, 32'd1, RESP_OKAY);
    expect_read(REG_RING_WR, 32'd0);
    ring_slots   = 1 << WIDE_RING_LOG2;
    expected.delete();
    okay_records = 0;
    pushed       = 0;
    sw_rd        = '0;
    slot_issued  = '0;
    error_burst  = -1;
    source_on    = 1'b1;
    drain(3 * ring_slots, 1'b0);
    source_on = 1'b0;
    repeat (2) @(negedge clk);
    one_column = 1'b1;
    repeat (3) @(negedge clk);
    while (rec_valid) @(negedge clk);
    drain(pushed, 1'b0);
    if (sw_rd != pushed) fail($sformatf("published %0d of %0d records", sw_rd, pushed));
    if (sw_rd < 2 * ring_slots) fail($sformatf("only %0d records through the ring", sw_rd));
    $display("tb_lhr_wr: %0d records published", sw_rd);

    if (errors == 0) $display("tb_lhr_wr: PASS");
    else $display("tb_lhr_wr: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
