// AXI master unit testbench

module tb_ty_axi;
  import ty_pta_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned MAX_LAT = 24;
  localparam int unsigned RD_SUBS = 16;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic flush = 1'b0;

  always #1 i_clk = !i_clk;

  // Read side
  logic     [RD_CLIENTS-1:0] rd_req_valid;
  logic     [RD_CLIENTS-1:0] rd_req_ready;
  rd_req_t  [RD_CLIENTS-1:0] rd_req;
  logic     [RD_CLIENTS-1:0] rd_beat_valid;
  rd_beat_t                  rd_beat;
  logic                      rd_idle;
  logic                      rd_err;

  // Write side
  logic     [WR_CLIENTS-1:0] wr_req_valid;
  logic     [WR_CLIENTS-1:0] wr_req_ready;
  wr_req_t  [WR_CLIENTS-1:0] wr_req;
  logic     [WR_CLIENTS-1:0] wr_beat_valid;
  logic     [WR_CLIENTS-1:0] wr_beat_ready;
  wr_beat_t [WR_CLIENTS-1:0] wr_beat;
  logic     [WR_CLIENTS-1:0] wr_done;
  logic     [WR_CLIENTS-1:0] wr_done_err;
  logic     [WR_CLIENTS-1:0] wr_pending;
  logic                      wr_idle;
  logic                      wr_err;

  // AXI bus
  logic                      arvalid;
  logic                      arready;
  logic     [  AXI_ID_W-1:0] arid;
  logic     [AXI_ADDR_W-1:0] araddr;
  logic     [           7:0] arlen;
  logic     [           2:0] arsize;
  logic     [           1:0] arburst;
  logic                      rvalid;
  logic                      rready;
  logic     [  AXI_ID_W-1:0] rid;
  logic     [AXI_DATA_W-1:0] rdata;
  logic     [           1:0] rresp;
  logic                      rlast;
  logic                      awvalid;
  logic                      awready;
  logic     [  AXI_ID_W-1:0] awid;
  logic     [AXI_ADDR_W-1:0] awaddr;
  logic     [           7:0] awlen;
  logic     [           2:0] awsize;
  logic     [           1:0] awburst;
  logic                      wvalid;
  logic                      wready;
  logic     [AXI_DATA_W-1:0] wdata;
  logic     [AXI_STRB_W-1:0] wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      bready;
  logic     [  AXI_ID_W-1:0] bid;
  logic     [           1:0] bresp;

  ty_axi_rd u_rd (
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
    .o_m_axi_arsize (arsize),
    .o_m_axi_arburst(arburst),
    .i_m_axi_rvalid (rvalid),
    .o_m_axi_rready (rready),
    .i_m_axi_rid    (rid),
    .i_m_axi_rdata  (rdata),
    .i_m_axi_rresp  (rresp),
    .i_m_axi_rlast  (rlast)
  );

  ty_axi_wr u_wr (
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
    .o_pending      (wr_pending),
    .o_idle         (wr_idle),
    .o_err          (wr_err),
    .o_m_axi_awvalid(awvalid),
    .i_m_axi_awready(awready),
    .o_m_axi_awid   (awid),
    .o_m_axi_awaddr (awaddr),
    .o_m_axi_awlen  (awlen),
    .o_m_axi_awsize (awsize),
    .o_m_axi_awburst(awburst),
    .o_m_axi_wvalid (wvalid),
    .i_m_axi_wready (wready),
    .o_m_axi_wdata  (wdata),
    .o_m_axi_wstrb  (wstrb),
    .o_m_axi_wlast  (wlast),
    .i_m_axi_bvalid (bvalid),
    .o_m_axi_bready (bready),
    .i_m_axi_bid    (bid),
    .i_m_axi_bresp  (bresp)
  );

  // Test knobs, changed by phase
  int unsigned       ready_pct = 70;
  int unsigned       req_pct = 30;
  int unsigned       beat_pct = 80;
  int unsigned       err_mod = 0;
  int unsigned       lat_max = MAX_LAT;
  bit                traffic_on = 1'b1;
  bit                single_beats = 1'b0;
  bit                full_bursts = 1'b0;
  bit                rd_on = 1'b1;
  bit                w_stall = 1'b0;
  bit                resync = 1'b0;

  logic              rvalid_d;
  logic        [1:0] rresp_d;
  logic              flush_d;

  int unsigned       errors = 0;
  int unsigned       checks = 0;
  int unsigned       cycle = 0;

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Read data and error pattern, known to both sides
  function automatic beat_t pattern(addr_t addr);
    beat_t data;
    for (int word = 0; word < 8; word++) begin
      data[32*word+:32] = 32'(addr) * 32'h9E37_79B9 + 32'(word) * 32'h85EB_CA6B + 32'(addr >> 32);
    end
    return data;
  endfunction

  function automatic bit err_of(addr_t addr);
    if (err_mod == 0) return 1'b0;
    return ((32'(addr >> 5) * 32'h2545_F491) >> 20) % err_mod == 0;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Random request inside one 4 KiB page
  function automatic void random_burst(int unsigned max_beats, output addr_t addr,
                                       output int unsigned len);
    int unsigned beats;
    int unsigned room;
    addr  = {$urandom, $urandom} & 40'hFF_FFFF_FFE0;
    beats = single_beats ? 1 : 1 + ($urandom % max_beats);
    if (full_bursts) begin
      addr[7:0] = '0;
      beats = max_beats;
    end
    room  = (4096 - int'(addr[11:0])) / 32;
    if (beats > room) beats = room;
    len = beats - 1;
  endfunction

  // ---------------------------------------------------------------- memory model
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    addr_t               addr;
    int unsigned         len;
    int unsigned         beat;
    int unsigned         due;
  } mem_burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    bit                  err;
    int unsigned         due;
  } mem_resp_t;

  mem_burst_t  rd_bursts    [$];
  mem_burst_t  wr_bursts    [$];
  beat_t       w_data_q     [$];
  strb_t       w_strb_q     [$];
  bit          w_last_q     [$];
  mem_resp_t   b_q          [$];
  bit          wr_burst_err;
  int unsigned r_beats = 0;
  int unsigned w_beats = 0;

  // Pick the next R beat among IDs, oldest burst of each ID only
  function automatic int pick_read();
    int cand[$];
    for (int i = 0; i < rd_bursts.size(); i++) begin
      bit older = 1'b0;
      for (int j = 0; j < i; j++) if (rd_bursts[j].id == rd_bursts[i].id) older = 1'b1;
      if (!older && rd_bursts[i].due <= cycle) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom%cand.size()];
  endfunction

  function automatic int pick_resp();
    int cand[$];
    for (int i = 0; i < b_q.size(); i++) begin
      bit older = 1'b0;
      for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older = 1'b1;
      if (!older && b_q[i].due <= cycle) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom%cand.size()];
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_bursts.delete();
      wr_bursts.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      b_q.delete();
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      wr_burst_err = 1'b0;
    end else begin
      int pick;
      mem_burst_t burst;

      // Address and data acceptance
      if (arvalid && arready) begin
        if (arsize != 3'd5 || arburst != 2'b01) fail("AR size or burst type");
        if (arlen >= AXI_MAX_BEATS) fail("AR longer than 32 beats");
        if (int'(araddr[11:0]) + (int'(arlen) + 1) * 32 > 4096) fail("AR crosses 4 KiB");
        rd_bursts.push_back('{arid, araddr, arlen, 0, cycle + 1 + $urandom % lat_max});
      end
      if (awvalid && awready) begin
        if (awsize != 3'd5 || awburst != 2'b01) fail("AW size or burst type");
        if (awlen >= WR_MAX_BEATS) fail("AW longer than 8 beats");
        if (int'(awaddr[11:0]) + (int'(awlen) + 1) * 32 > 4096) fail("AW crosses 4 KiB");
        wr_bursts.push_back('{awid, awaddr, awlen, 0, 0});
      end
      if (wvalid && wready) begin
        w_data_q.push_back(wdata);
        w_strb_q.push_back(wstrb);
        w_last_q.push_back(wlast);
        w_beats++;
      end

      // Match write data to addresses in order
      while (wr_bursts.size() != 0 && w_data_q.size() != 0) begin
        burst = wr_bursts[0];
        wr_write_check(burst, w_data_q[0], w_strb_q[0], w_last_q[0]);
        if (err_of(burst.addr + 40'(32 * burst.beat))) wr_burst_err = 1'b1;
        void'(w_data_q.pop_front());
        void'(w_strb_q.pop_front());
        void'(w_last_q.pop_front());
        if (burst.beat == burst.len) begin
          b_q.push_back('{burst.id, wr_burst_err, cycle + 1 + $urandom % lat_max});
          wr_burst_err = 1'b0;
          void'(wr_bursts.pop_front());
        end else begin
          wr_bursts[0].beat++;
        end
      end

      // R beats, interleaved across IDs
      rvalid <= 1'b0;
      pick = chance(ready_pct) ? pick_read() : -1;
      if (pick >= 0) begin
        burst = rd_bursts[pick];
        rvalid <= 1'b1;
        rid    <= burst.id;
        rdata  <= pattern(burst.addr + 40'(32 * burst.beat));
        rresp  <= err_of(burst.addr + 40'(32 * burst.beat)) ? 2'b10 : 2'b00;
        rlast  <= (burst.beat == burst.len);
        r_beats++;
        if (burst.beat == burst.len) rd_bursts.delete(pick);
        else rd_bursts[pick].beat++;
      end else begin
        rid   <= AXI_ID_W'($urandom);
        rdata <= {8{$urandom}};
        rlast <= 1'($urandom);
      end

      // B responses
      bvalid <= 1'b0;
      pick = chance(ready_pct) ? pick_resp() : -1;
      if (pick >= 0) begin
        bvalid <= 1'b1;
        bid    <= b_q[pick].id;
        bresp  <= b_q[pick].err ? 2'b10 : 2'b00;
        b_q.delete(pick);
      end

      arready <= chance(ready_pct);
      awready <= chance(ready_pct);
      wready  <= chance(ready_pct) && !w_stall;
    end
  end

  // ---------------------------------------------------------------- read clients
  typedef struct {
    addr_t       addr;
    int unsigned len;
    int unsigned beat;
  } rd_exp_t;

  rd_exp_t     rd_exp             [RD_CLIENTS][RD_SUBS][$];
  int unsigned rd_outstanding = 0;

  // Clients keep room for their bursts, so their outstanding reads are bounded
  function automatic int unsigned rd_client_bursts(int unsigned c);
    int unsigned n = 0;
    for (int s = 0; s < RD_SUBS; s++) n += rd_exp[c][s].size();
    return n;
  endfunction
  int unsigned rd_delivered = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_valid <= '0;
      for (int c = 0; c < RD_CLIENTS; c++) for (int s = 0; s < RD_SUBS; s++) rd_exp[c][s].delete();
      rd_outstanding = 0;
    end else begin
      // Scoreboard delivered beats
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (rd_beat_valid[c]) begin
          int unsigned s;
          rd_exp_t e;
          rd_delivered++;
          s = rd_beat.sub_id;
          // A beat that arrived in the cycle before a flush is delivered in its first cycle
          if (flush_d) fail($sformatf("read beat delivered to client %0d after a flush cycle", c));
          if (s >= rd_id_count(c) || rd_exp[c][s].size() == 0) begin
            fail($sformatf("unexpected read beat client %0d sub %0d", c, s));
          end else begin
            e = rd_exp[c][s][0];
            checks++;
            if (rd_beat.data !== pattern(e.addr + 40'(32 * e.beat)))
              fail($sformatf("read data client %0d sub %0d beat %0d", c, s, e.beat));
            if (rd_beat.last !== (e.beat == e.len)) fail($sformatf("read last client %0d", c));
            if (rd_beat.err !== err_of(e.addr + 40'(32 * e.beat)))
              fail($sformatf("read err client %0d", c));
            if (e.beat == e.len) void'(rd_exp[c][s].pop_front());
            else rd_exp[c][s][0].beat++;
          end
        end
      end
      if ($countones(rd_beat_valid) > 1) fail("read beat to two clients");
      if (rd_err !== (rvalid_d && rresp_d[1])) fail("read error pulse");

      // Accepted requests
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          rd_exp[c][rd_req[c].sub_id].push_back('{rd_req[c].addr, rd_req[c].len, 0});
          rd_outstanding++;
          rd_req_valid[c] <= 1'b0;
        end
      end
      if (rvalid && rlast) rd_outstanding--;

      // New requests, held until accepted
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (flush) begin
          rd_req_valid[c] <= 1'b0;
        end else if (!(rd_req_valid[c] && !rd_req_ready[c]) && traffic_on && rd_on && chance(
            req_pct
          ) && rd_client_bursts(
            c
          ) < 4 * rd_id_count(
            c
          )) begin
          addr_t addr;
          int unsigned len;
          random_burst(AXI_MAX_BEATS, addr, len);
          rd_req_valid[c]  <= 1'b1;
          rd_req[c].addr   <= addr;
          rd_req[c].len    <= AXI_LEN_W'(len);
          rd_req[c].sub_id <= RD_SUBID_W'($urandom % rd_id_count(c));
        end
      end
    end
  end

  always @(posedge i_clk) begin
    rvalid_d <= rvalid && i_rst_n;
    rresp_d  <= rresp;
  end

  // ---------------------------------------------------------------- write clients
  typedef struct {
    addr_t       addr;
    int unsigned len;
    beat_t       data[WR_MAX_BEATS];
    strb_t       strb[WR_MAX_BEATS];
  } wr_exp_t;

  wr_exp_t     wr_gen           [WR_CLIENTS] [$];
  wr_exp_t     wr_acc           [WR_CLIENTS] [$];
  wr_exp_t     wr_issued        [WR_CLIENTS] [$];
  int unsigned wr_beat_idx      [WR_CLIENTS];
  int unsigned wr_outstanding   [WR_CLIENTS];
  bit          wr_resp_err      [WR_CLIENTS] [$];
  int unsigned wr_responses = 0;
  int unsigned accepted_bursts = 0;
  int unsigned accepted_beats = 0;

  task automatic wr_write_check(mem_burst_t burst, beat_t data, strb_t strb, bit last);
    int unsigned c;
    wr_exp_t e;
    c = burst.id;
    checks++;
    if (c >= WR_CLIENTS) begin
      fail($sformatf("AW ID %0d out of range", c));
      return;
    end
    if (burst.beat == 0) begin
      if (wr_acc[c].size() == 0) begin
        fail($sformatf("write burst from client %0d that was not accepted", c));
        return;
      end
      e = wr_acc[c].pop_front();
      if (e.addr !== burst.addr || e.len != burst.len)
        fail(
          $sformatf(
          "AW client %0d addr %h len %0d, expected %h %0d", c, burst.addr, burst.len, e.addr, e.len
          ));
      wr_issued[c].push_back(e);
      wr_resp_err[c].push_back(1'b0);
    end
    e = wr_issued[c][$];
    if (data !== e.data[burst.beat] || strb !== e.strb[burst.beat])
      fail($sformatf("W data client %0d beat %0d", c, burst.beat));
    if (last !== (burst.beat == burst.len))
      fail($sformatf("W last client %0d beat %0d", c, burst.beat));
    if (err_of(burst.addr + 40'(32 * burst.beat))) wr_resp_err[c][$] = 1'b1;
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_req_valid  <= '0;
      wr_beat_valid <= '0;
      for (int c = 0; c < WR_CLIENTS; c++) begin
        wr_gen[c].delete();
        wr_acc[c].delete();
        wr_issued[c].delete();
        wr_resp_err[c].delete();
        wr_beat_idx[c] = 0;
        wr_outstanding[c] = 0;
      end
    end else begin
      for (int c = 0; c < WR_CLIENTS; c++) begin
        // Responses in order per client
        if (wr_done[c]) begin
          wr_responses++;
          if (wr_issued[c].size() == 0) begin
            fail($sformatf("write response to client %0d with nothing issued", c));
          end else begin
            void'(wr_issued[c].pop_front());
            if (wr_done_err[c] !== wr_resp_err[c].pop_front())
              fail($sformatf("write error client %0d", c));
          end
        end else if (wr_done_err[c]) begin
          fail("done_err without done");
        end
        if (bvalid && bid == AXI_ID_W'(c)) wr_outstanding[c]--;

        // Requests and beats
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          accepted_bursts++;
          wr_acc[c].push_back(wr_gen[c][$]);
          wr_outstanding[c]++;
          wr_req_valid[c] <= 1'b0;
        end
        if (wr_beat_valid[c] && wr_beat_ready[c]) begin
          accepted_beats++;
          wr_beat_valid[c] <= 1'b0;
          if (wr_beat_idx[c] == wr_gen[c][0].len) begin
            void'(wr_gen[c].pop_front());
            wr_beat_idx[c] = 0;
          end else begin
            wr_beat_idx[c]++;
          end
        end

        if (flush) begin
          wr_req_valid[c]  <= 1'b0;
          wr_beat_valid[c] <= 1'b0;
          wr_gen[c].delete();
          wr_beat_idx[c] = 0;
        end else begin
          // New burst; its beats may lead its request
          if (!(wr_req_valid[c] && !wr_req_ready[c]) && wr_gen[c].size() < 2 && traffic_on &&
              chance(
              req_pct
            )) begin
            wr_exp_t e;
            addr_t addr;
            int unsigned len;
            random_burst(WR_MAX_BEATS, addr, len);
            e.addr = addr;
            e.len  = len;
            for (int b = 0; b < WR_MAX_BEATS; b++) begin
              e.data[b] = {8{$urandom}};
              e.strb[b] = chance(50) ? '1 : {$urandom};
            end
            wr_gen[c].push_back(e);
            wr_req_valid[c] <= 1'b1;
            wr_req[c].addr  <= addr;
            wr_req[c].len   <= AXI_LEN_W'(len);
          end
          if (!(wr_beat_valid[c] && !wr_beat_ready[c]) && wr_gen[c].size() != 0 && chance(
              beat_pct
            )) begin
            wr_exp_t e;
            e = wr_gen[c][0];
            wr_beat_valid[c] <= 1'b1;
            wr_beat[c].data  <= e.data[wr_beat_idx[c]];
            wr_beat[c].strb  <= e.strb[wr_beat_idx[c]];
            wr_beat[c].last  <= (wr_beat_idx[c] == e.len);
          end
        end
      end
    end
  end

  // Idle, pending and error flags against the model
  always @(negedge i_clk) begin
    if (i_rst_n) begin
      int unsigned sum;
      cycle++;
      sum = 0;
      for (int c = 0; c < WR_CLIENTS; c++) begin
        sum += wr_outstanding[c];
        if (!flush && !flush_d && !resync && wr_pending[c] !== (wr_outstanding[c] != 0))
          fail($sformatf(
               "pending client %0d is %0b, expected %0d outstanding",
               c,
               wr_pending[c],
               wr_outstanding[c]
               ));
      end
      if (!flush && !flush_d && !resync && wr_idle !== (sum == 0)) fail("write idle");
      if (rd_idle !== (rd_outstanding == 0))
        fail($sformatf("read idle %0b with %0d outstanding", rd_idle, rd_outstanding));
      if (wr_err !== |wr_done_err) fail("write error pulse");
    end
  end

  always @(posedge i_clk) flush_d <= flush;

  // Outputs low in reset: the AXI ports in every reset cycle, the outputs to the clients, which
  // come from reset flops, from the first clock edge in reset on
  logic rst_n_d = 1'b0;

  always @(posedge i_clk) rst_n_d <= i_rst_n;

  always @(negedge i_clk) begin
    if (!i_rst_n && cycle > 0) begin
      if (arvalid || awvalid || wvalid || rready || bready)
        fail("AXI valid or ready output high in reset");
      if (!rst_n_d && (|rd_req_ready || |wr_req_ready || |wr_beat_ready || |rd_beat_valid ||
                       |wr_done || |wr_done_err))
        fail("client valid or ready output high after a clock edge in reset");
    end
  end

  // ---------------------------------------------------------------- sequencing
  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge i_clk);
  endtask

  task automatic do_flush();
    int unsigned held = 0;
    flush <= 1'b1;
    @(posedge i_clk);
    while (held < 2 || !(rd_idle && wr_idle)) begin
      @(posedge i_clk);
      held++;
      if (held > WATCHDOG) begin
        fail("flush did not drain");
        break;
      end
    end
    flush <= 1'b0;
    // Drop what the flush discarded from the expectations
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_acc[c].delete();
      wr_outstanding[c] = 0;
    end
    for (int c = 0; c < RD_CLIENTS; c++) for (int s = 0; s < RD_SUBS; s++) rd_exp[c][s].delete();
    @(posedge i_clk);
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (wr_issued[c].size() != 0) fail("write issued but unanswered after flush");
    end
  endtask

  task automatic drain();
    int unsigned waited = 0;
    int unsigned quiet = 0;
    traffic_on = 1'b0;
    while (quiet < 4) begin
      @(posedge i_clk);
      waited++;
      quiet = (rd_idle && wr_idle && rd_req_valid == '0 && wr_req_valid == '0) ? quiet + 1 : 0;
      if (waited > WATCHDOG) begin
        fail("traffic did not drain");
        break;
      end
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (wr_acc[c].size() != 0 || wr_issued[c].size() != 0)
        fail($sformatf("write client %0d left bursts", c));
    end
    for (int c = 0; c < RD_CLIENTS; c++) begin
      for (int s = 0; s < RD_SUBS; s++) begin
        if (rd_exp[c][s].size() != 0) begin
          fail($sformatf(
               "read client %0d sub %0d left %0d bursts, first at %h len %0d beat %0d",
               c,
               s,
               rd_exp[c][s].size(),
               rd_exp[c][s][0].addr,
               rd_exp[c][s][0].len,
               rd_exp[c][s][0].beat
               ));
        end
      end
    end
    traffic_on = 1'b1;
  endtask

  // Measure W and AR rates with no backpressure
  task automatic throughput();
    int unsigned w_start;
    int unsigned r_start;
    int unsigned window = 400;
    drain();
    ready_pct = 100;
    req_pct   = 100;
    beat_pct  = 100;
    lat_max   = 4;
    run(50);
    w_start = w_beats;
    r_start = r_beats;
    run(window);
    $display("throughput: %0d W beats and %0d R beats in %0d cycles", w_beats - w_start,
             r_beats - r_start, window);
    if (w_beats - w_start < window * 95 / 100) fail("W channel not kept busy");
    if (r_beats - r_start < window * 95 / 100) fail("R channel not kept busy");
    drain();
    single_beats = 1'b1;
    run(50);
    w_start = w_beats;
    r_start = r_beats;
    run(window);
    $display("single beats: %0d W beats and %0d R beats in %0d cycles", w_beats - w_start,
             r_beats - r_start, window);
    if (w_beats - w_start < window * 90 / 100) fail("single-beat writes not back to back");
    if (r_beats - r_start < window * 90 / 100) fail("single-beat reads not back to back");
    drain();
    single_beats = 1'b0;
  endtask

  // Release a two-cycle flush while committed W beats still stream, so the buffer
  // accounting must take the beat that leaves in the last flush cycle
  task automatic short_flush();
    int unsigned waited = 0;
    int unsigned pending_beats;
    bit          streamed;
    drain();
    rd_on     = 1'b0;
    ready_pct = 100;
    req_pct   = 60;
    beat_pct  = 100;
    w_stall   = 1'b1;
    do begin
      @(posedge i_clk);
      pending_beats = 0;
      foreach (wr_bursts[i]) pending_beats += wr_bursts[i].len + 1 - wr_bursts[i].beat;
      if (++waited > WATCHDOG) begin
        fail("no committed bursts built up with W stalled");
        break;
      end
    end while (pending_beats < 12);
    traffic_on = 1'b0;
    w_stall    = 1'b0;
    @(posedge i_clk);
    flush <= 1'b1;
    @(posedge i_clk);
    @(posedge i_clk);
    streamed = wvalid && wready;
    flush  <= 1'b0;
    resync = 1'b1;
    if (!streamed) fail("no W beat in the last flush cycle");

    // Bursts accepted but not committed were dropped; committed ones already have their AW
    @(negedge i_clk);
    for (int c = 0; c < WR_CLIENTS; c++) begin
      int unsigned kept = 0;
      foreach (wr_bursts[i]) if (wr_bursts[i].id == AXI_ID_W'(c) && wr_bursts[i].beat == 0) kept++;
      while (wr_acc[c].size() > kept) begin
        void'(wr_acc[c].pop_back());
        wr_outstanding[c]--;
      end
    end
    @(posedge i_clk);
    @(negedge i_clk);
    resync = 1'b0;
    drain();
    traffic_on = 1'b0;

    // With W stalled the buffer must take three full bursts, its whole depth
    full_bursts = 1'b1;
    w_stall = 1'b1;
    traffic_on = 1'b1;
    accepted_bursts = 0;
    accepted_beats = 0;
    run(200);
    traffic_on = 1'b0;
    run(20);
    // Requests past the buffer wait in the master's client slots, one a client, and their
    // beats are not collected
    $display("short flush: %0d full bursts and %0d beats taken with W stalled", accepted_bursts,
             accepted_beats);
    if (accepted_beats != 3 * WR_MAX_BEATS)
      fail($sformatf("%0d beats fit the write buffer, expected %0d", accepted_beats,
                     3 * WR_MAX_BEATS));
    if (accepted_bursts < 3 || accepted_bursts > 3 + WR_CLIENTS)
      fail($sformatf("%0d full bursts taken with W stalled, expected 3 to %0d", accepted_bursts,
                     3 + WR_CLIENTS));
    w_stall = 1'b0;
    full_bursts = 1'b0;
    drain();
    rd_on     = 1'b1;
    ready_pct = 70;
    req_pct   = 30;
    beat_pct  = 80;
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_ty_axi: reset");
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;

    $display("tb_ty_axi: random traffic with backpressure");
    run(CYCLES / 4);
    drain();

    $display("tb_ty_axi: error responses");
    err_mod = 7;
    run(CYCLES / 8);
    drain();
    err_mod = 0;

    $display("tb_ty_axi: flushes in mid traffic");
    for (int i = 0; i < 20; i++) begin
      run(20 + $urandom % 200);
      do_flush();
    end
    drain();

    $display("tb_ty_axi: flush released while W streams");
    short_flush();

    $display("tb_ty_axi: light load, long latency");
    req_pct = 3;
    lat_max = 64;
    run(CYCLES / 8);
    drain();

    $display("tb_ty_axi: heavy load");
    req_pct   = 90;
    ready_pct = 40;
    lat_max   = MAX_LAT;
    run(CYCLES / 8);
    drain();

    $display("tb_ty_axi: throughput");
    throughput();

    $display("tb_ty_axi: reset in mid traffic");
    ready_pct = 70;
    req_pct   = 30;
    beat_pct  = 80;
    run(300);
    i_rst_n <= 1'b0;
    run(3);
    i_rst_n <= 1'b1;
    run(CYCLES / 8);
    drain();

    $display("tb_ty_axi: %0d checks, %0d read beats delivered, %0d write responses", checks,
             rd_delivered, wr_responses);
    if (checks < 1000 || rd_delivered < 1000 || wr_responses < 200)
      fail("too little traffic checked");
    if (errors == 0) $display("tb_ty_axi: PASS");
    else $display("tb_ty_axi: FAIL with %0d errors", errors);
    $finish;
  end

  initial begin
    #(4 * WATCHDOG * 2);
    $error("tb_ty_axi: watchdog");
    $finish;
  end

endmodule
