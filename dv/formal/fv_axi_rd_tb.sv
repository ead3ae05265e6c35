// Read master harness under random traffic

module fv_axi_rd_tb;
  import ty_pta_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned PAGE_4K = 4096;
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned LIVE_MAX = 24;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      flush;
  logic     [RD_CLIENTS-1:0] req_valid;
  rd_req_t  [RD_CLIENTS-1:0] req;
  logic                      arready;
  logic                      rvalid;
  logic     [AXI_ID_W-1:0]   rid;
  beat_t                     rdata;
  logic     [1:0]            rresp;
  logic                      rlast;
  logic     [AXI_ID_W-1:0]   watch_id;
  logic                      pick;
  int unsigned               seed;

  // Bursts the memory owes, by ID, and the beat each has reached
  int unsigned               lens[IDS][$];
  int unsigned               beat_index[IDS];
  int unsigned               bursts;
  int unsigned               beats;
  int unsigned               live;
  int unsigned               tracked;

  always #1 clk = !clk;

  fv_axi_rd u_fv (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_flush    (flush),
    .i_req_valid(req_valid),
    .i_req      (req),
    .i_arready  (arready),
    .i_rvalid   (rvalid),
    .i_rid      (rid),
    .i_rdata    (rdata),
    .i_rresp    (rresp),
    .i_rlast    (rlast),
    .i_watch_id (watch_id),
    .i_pick     (pick)
  );

  function automatic rd_req_t new_req(int unsigned client);
    rd_req_t     r;
    int unsigned count;
    count    = 1 + ($urandom % AXI_MAX_BEATS);
    r.len    = AXI_LEN_W'(count - 1);
    r.addr   = {AXI_ADDR_W'($urandom) << 12} |
               AXI_ADDR_W'(($urandom % (PAGE_4K / AXI_BEAT_BYTES - count + 1)) * AXI_BEAT_BYTES);
    r.sub_id = (client == RD_FILL) ? RD_SUBID_W'($urandom) : '0;
    return r;
  endfunction

  // Sample handshakes at the edge, then drive the next cycle
  always @(posedge clk) begin
    logic        flush_now;
    int unsigned open_ids[$];
    int unsigned id;
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        lens[i].delete();
        beat_index[i] = 0;
      end
      live = 0;
      req_valid <= '0;
      rvalid    <= 1'b0;
      flush     <= 1'b0;
    end else begin
      // Record handshakes of this cycle
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (req_valid[c] && u_fv.o_req_ready[c]) begin
          bursts++;
          live++;
        end
      end
      if (rvalid && rlast) live--;
      if (u_fv.r_ours && rlast) tracked++;
      if (u_fv.arvalid && arready) lens[u_fv.arid].push_back(int'(u_fv.arlen));
      if (rvalid) beats++;

      // Flush now and then, dropping the requests not taken
      flush_now = ($urandom % 700) == 0;
      flush <= flush_now;

      // Requests are held until taken
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (flush_now) begin
          req_valid[c] <= 1'b0;
        end else if (!req_valid[c] || u_fv.o_req_ready[c]) begin
          req_valid[c] <= live < LIVE_MAX && ($urandom % 4) == 0;
          req[c]       <= new_req(c);
        end
      end

      // Memory side: any open ID may send its next beat, so IDs interleave
      arready <= ($urandom % 3) != 0;
      open_ids.delete();
      for (int i = 0; i < IDS; i++) if (lens[i].size() != 0) open_ids.push_back(i);
      if (open_ids.size() != 0 && ($urandom % 4) != 0) begin
        id     = open_ids[$urandom % open_ids.size()];
        rvalid <= 1'b1;
        rid    <= AXI_ID_W'(id);
        rdata  <= {8{$urandom}};
        rresp  <= (($urandom % 50) == 0) ? RESP_SLVERR : RESP_OKAY;
        rlast  <= beat_index[id] == lens[id][0];
        if (beat_index[id] == lens[id][0]) begin
          void'(lens[id].pop_front());
          beat_index[id] = 0;
        end else begin
          beat_index[id]++;
        end
      end else begin
        rvalid <= 1'b0;
      end
    end
    pick <= ($urandom % 2) == 0;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    bursts   = 0;
    beats    = 0;
    tracked  = 0;
    arready  = 1'b0;
    rid      = '0;
    rdata    = '0;
    rresp    = '0;
    rlast    = 1'b0;
    req      = '0;
    watch_id = AXI_ID_W'(16 + seed % 16);

    // Reset, run, reset in mid-traffic with another watched ID, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_axi_rd_tb: traffic for %0d cycles, watching ID %0d", CYCLES, watch_id);
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_axi_rd_tb: %0d bursts accepted, %0d beats, reset in mid-traffic", bursts, beats);
    repeat (2) @(posedge clk);
    watch_id <= AXI_ID_W'(RD_POINTS);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    if (bursts < 800 || beats < 12000 || tracked < 10) begin
      $error("fv_axi_rd_tb: only %0d bursts, %0d beats and %0d tracked bursts", bursts, beats,
             tracked);
    end
    $display("fv_axi_rd_tb: %0d bursts accepted, %0d beats, %0d tracked bursts", bursts, beats,
             tracked);
    $display("fv_axi_rd_tb: PASSED");
    $finish;
  end

endmodule
