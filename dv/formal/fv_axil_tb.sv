// AXI4-Lite slave harness under random traffic

module fv_axil_tb;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned MIN_EACH = 200;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                awvalid;
  logic [  ADDR_W-1:0] awaddr;
  logic                wvalid;
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                bready;
  logic                arvalid;
  logic [  ADDR_W-1:0] araddr;
  logic                rready;
  logic [         1:0] wr_resp;
  logic [  DATA_W-1:0] rd_data;
  logic [         1:0] rd_resp;
  int unsigned         seed;

  always #1 clk = !clk;

  fv_axil #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W)
  ) u_harness (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_s_axil_awvalid(awvalid),
    .i_s_axil_awaddr (awaddr),
    .i_s_axil_wvalid (wvalid),
    .i_s_axil_wdata  (wdata),
    .i_s_axil_wstrb  (wstrb),
    .i_s_axil_bready (bready),
    .i_s_axil_arvalid(arvalid),
    .i_s_axil_araddr (araddr),
    .i_s_axil_rready (rready),
    .i_wr_resp       (wr_resp),
    .i_rd_data       (rd_data),
    .i_rd_resp       (rd_resp)
  );

  // Count the transfers of each kind, so that a run without traffic fails
  int unsigned writes_aw_first = 0;
  int unsigned writes_w_first = 0;
  int unsigned writes_together = 0;
  int unsigned reads = 0;
  int unsigned reads_held = 0;
  int unsigned b_stalls = 0;
  int unsigned r_stalls = 0;
  logic        aw_first_r = 1'b0;
  logic        w_first_r = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_first_r <= 1'b0;
      w_first_r  <= 1'b0;
    end else begin
      if (u_harness.o_wr_req) begin
        if (aw_first_r) writes_aw_first++;
        else if (w_first_r) writes_w_first++;
        else writes_together++;
        aw_first_r <= 1'b0;
        w_first_r  <= 1'b0;
      end else begin
        if (awvalid && u_harness.o_s_axil_awready) aw_first_r <= 1'b1;
        if (wvalid && u_harness.o_s_axil_wready) w_first_r <= 1'b1;
      end
      if (u_harness.o_rd_req) reads++;
      if (arvalid && u_harness.o_s_axil_arready &&
          ((awvalid && u_harness.o_s_axil_awready) || (wvalid && u_harness.o_s_axil_wready))) begin
        reads_held++;
      end
      if (u_harness.o_s_axil_bvalid && !bready) b_stalls++;
      if (u_harness.o_s_axil_rvalid && !rready) r_stalls++;
    end
  end

  // Drive a host after each edge: a valid holds until it is taken. The phases change the rates,
  // so that reads meet writes in some phases and run alone in others.
  always @(posedge clk) begin
    int unsigned phase;
    int unsigned aw_rate;
    int unsigned w_rate;
    int unsigned ready_rate;
    phase      = ($time / 1000) % 5;
    aw_rate    = (phase == 3) ? 0 : (phase == 1) ? 1 : 4;
    w_rate     = (phase == 3) ? 0 : (phase == 2) ? 1 : 4;
    ready_rate = (phase >= 3) ? 3 : 6;
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;
    end else begin
      if (!awvalid || u_harness.o_s_axil_awready) begin
        awvalid <= ($urandom % 8) < aw_rate;
        awaddr  <= ADDR_W'($urandom);
      end
      if (!wvalid || u_harness.o_s_axil_wready) begin
        wvalid <= ($urandom % 8) < w_rate;
        wdata  <= DATA_W'($urandom);
        wstrb  <= 4'($urandom);
      end
      if (!arvalid || u_harness.o_s_axil_arready) begin
        arvalid <= ($urandom % 8) < 4;
        araddr  <= ADDR_W'($urandom);
      end
      bready <= ($urandom % 8) < ready_rate;
      rready <= ($urandom % 8) < ready_rate;
    end
    wr_resp <= 2'($urandom);
    rd_data <= DATA_W'($urandom);
    rd_resp <= 2'($urandom);
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    awvalid = 1'b0;
    awaddr  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    rready  = 1'b0;
    wr_resp = '0;
    rd_data = '0;
    rd_resp = '0;

    // Reset, run, reset in mid-traffic twice, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_axil_tb: traffic for %0d cycles", CYCLES);
    for (int part = 0; part < 3; part++) begin
      repeat (CYCLES / 3) @(posedge clk);
      if (part < 2) begin
        rst_n <= 1'b0;
        $display("fv_axil_tb: reset in mid-traffic");
        repeat (1 + part) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    $display("fv_axil_tb: writes %0d with AW first, %0d with W first, %0d together, reads %0d",
             writes_aw_first, writes_w_first, writes_together, reads);
    $display("fv_axil_tb: reads taken beside a write half %0d", reads_held);
    $display("fv_axil_tb: cycles with B waiting %0d, with R waiting %0d", b_stalls, r_stalls);
    if (writes_aw_first < MIN_EACH || writes_w_first < MIN_EACH || writes_together < MIN_EACH ||
        reads < MIN_EACH || reads_held < MIN_EACH || b_stalls < MIN_EACH ||
        r_stalls < MIN_EACH) begin
      $error("fv_axil_tb: FAIL, too few transfers of some kind");
    end else begin
      $display("fv_axil_tb: PASSED");
    end
    $finish;
  end

endmodule
