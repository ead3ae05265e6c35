// Write master harness under random traffic

module fv_axi_wr_tb;
  import ty_pta_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned PAGE_4K = 4096;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       flush;
  logic     [WR_CLIENTS-1:0]  req_valid;
  wr_req_t  [WR_CLIENTS-1:0]  req;
  logic     [WR_CLIENTS-1:0]  beat_valid;
  wr_beat_t [WR_CLIENTS-1:0]  beat;
  logic                       awready;
  logic                       wready;
  logic                       bvalid;
  logic     [AXI_ID_W-1:0]    bid;
  logic     [1:0]             bresp;
  logic                       pick;
  logic     [1:0]             pick_client;
  logic     [2:0]             pick_beat;
  int unsigned                seed;

  // Bursts each client still has to hand over, and IDs waiting for a response
  int unsigned                lens[WR_CLIENTS][$];
  int unsigned                beat_index[WR_CLIENTS];
  logic     [AXI_ID_W-1:0]    answers[$];
  int unsigned                bursts;

  always #1 clk = !clk;

  fv_axi_wr u_fv (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_flush      (flush),
    .i_req_valid  (req_valid),
    .i_req        (req),
    .i_beat_valid (beat_valid),
    .i_beat       (beat),
    .i_awready    (awready),
    .i_wready     (wready),
    .i_bvalid     (bvalid),
    .i_bid        (bid),
    .i_bresp      (bresp),
    .i_pick       (pick),
    .i_pick_client(pick_client),
    .i_pick_beat  (pick_beat)
  );

  function automatic wr_req_t new_req();
    wr_req_t     r;
    int unsigned beats;
    beats  = 1 + ($urandom % WR_MAX_BEATS);
    r.len  = AXI_LEN_W'(beats - 1);
    r.addr = {AXI_ADDR_W'($urandom) << 12} |
             AXI_ADDR_W'(($urandom % (PAGE_4K / AXI_BEAT_BYTES - beats + 1)) * AXI_BEAT_BYTES);
    return r;
  endfunction

  // Sample handshakes at the edge, then drive the next cycle
  always @(posedge clk) begin
    logic flush_now;
    if (!rst_n) begin
      for (int c = 0; c < WR_CLIENTS; c++) begin
        lens[c].delete();
        beat_index[c] = 0;
      end
      answers.delete();
      req_valid  <= '0;
      beat_valid <= '0;
      bvalid     <= 1'b0;
      flush      <= 1'b0;
    end else begin
      // Record handshakes of this cycle
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (req_valid[c] && u_fv.o_req_ready[c]) begin
          lens[c].push_back(int'(req[c].len));
          bursts++;
        end
        if (beat_valid[c] && u_fv.o_beat_ready[c]) begin
          if (beat_index[c] == lens[c][0]) begin
            void'(lens[c].pop_front());
            beat_index[c] = 0;
          end else begin
            beat_index[c]++;
          end
        end
      end
      if (u_fv.awvalid && awready) answers.push_back(u_fv.awid);

      // Flush now and then; the clients drop what was not taken
      flush_now = ($urandom % 700) == 0;
      flush <= flush_now;
      if (flush_now) begin
        for (int c = 0; c < WR_CLIENTS; c++) begin
          lens[c].delete();
          beat_index[c] = 0;
        end
      end

      // Requests are held until taken, beats likewise
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (flush_now) begin
          req_valid[c]  <= 1'b0;
          beat_valid[c] <= 1'b0;
        end else begin
          if (!req_valid[c] || u_fv.o_req_ready[c]) begin
            req_valid[c] <= ($urandom % 3) == 0;
            req[c]       <= new_req();
          end
          if (!beat_valid[c] || u_fv.o_beat_ready[c]) begin
            beat_valid[c] <= (lens[c].size() != 0) && ($urandom % 4 != 0);
            beat[c].data  <= {8{$urandom}};
            beat[c].strb  <= strb_t'({$urandom, $urandom});
            beat[c].last  <= (lens[c].size() != 0) && (beat_index[c] == lens[c][0]);
          end
        end
      end

      // Memory side: ready now and then, one response at a time
      awready <= ($urandom % 3) != 0;
      wready  <= ($urandom % 4) != 0;
      if (answers.size() != 0 && ($urandom % 3) == 0) begin
        bvalid <= 1'b1;
        bid    <= answers.pop_front();
        bresp  <= (($urandom % 50) == 0) ? RESP_SLVERR : RESP_OKAY;
      end else begin
        bvalid <= 1'b0;
      end
    end
    pick      <= ($urandom % 4) == 0;
    pick_client <= 2'($urandom);
    pick_beat <= 3'($urandom);
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    bursts  = 0;
    awready = 1'b0;
    wready  = 1'b0;
    bid     = '0;
    bresp   = '0;
    req     = '0;
    beat    = '0;

    // Reset, run, reset in mid-traffic, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_axi_wr_tb: traffic for %0d cycles", CYCLES);
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_axi_wr_tb: %0d bursts accepted, reset in mid-traffic", bursts);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    if (bursts < 1000) begin
      $error("fv_axi_wr_tb: only %0d bursts accepted", bursts);
    end
    $display("fv_axi_wr_tb: %0d bursts accepted", bursts);
    $display("fv_axi_wr_tb: PASSED");
    $finish;
  end

endmodule
