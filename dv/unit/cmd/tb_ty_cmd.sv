// Command path directed testbench

module tb_ty_cmd;
  import ty_pta_pkg::*;

  localparam string TB_NAME = "tb_ty_cmd";
  localparam int unsigned RUN_LIMIT = 100000;
  localparam int unsigned VOXELS = 123;
  localparam int unsigned PAGES = 45;
  localparam int unsigned STASH_HIGH = 3;
  localparam int unsigned WRITE_DELAY = 0;
  localparam int unsigned ACCESS_GAP = 0;
  localparam int unsigned HEAD_LIMIT = 2000;
  localparam int unsigned HEAD_GAP = 0;
  localparam bit OUT_WRITER = 1'b0;
  localparam int unsigned JOB_CYCLES = 30;

  // Job units
  perf_evt_t evt;
  logic      build_done = 1'b0;
  logic      build_err_valid = 1'b0;
  error_e    build_err_code = ERR_TABLE_FULL;
  logic      attn_done = 1'b0;
  logic      attn_err_valid = 1'b0;

  `include "tb_ty_cmd_harness.svh"

  // ---------------------------------------------------------------- stub units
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

  // Start a job stub on each start pulse out of reset. The stubs are held in reset with the
  // design, whose start outputs show their random start values at the first clock edge.
  always @(posedge i_clk) begin
    if (i_rst_n && build_start)
      fork
        run_job(1'b0, 0);
      join_none
    if (i_rst_n && attn_start)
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

  // Check the strobes of every status beat. Every status write of a failed job follows
  // exactly one flush, and an OK job has none.
  task automatic observe_write(addr_t addr, logic [AXI_ID_W-1:0] id, bit last);
    logic [7:0] code;
    code = wdata_m[7:0];
    if (wstrb_m != '1) fail("status strobes");
    if (flush) fail("status written during a flush");
    if (code != 8'(ERR_NONE)) flush_faults++;
    if (flush_pulses != ((code != 8'(ERR_NONE)) ? 1 : 0))
      fail($sformatf("status of %h with code %0d after %0d flush pulses", addr, code, flush_pulses));
    flush_pulses = 0;
  endtask

  initial begin
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] busy_cycles;
    logic [31:0] queries;
    logic [31:0] fetches;
    logic [31:0] capped;

    $display("tb_ty_cmd: reset and register map");
    start_test();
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

    end_test();
  end

endmodule
