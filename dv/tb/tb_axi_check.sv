// AXI protocol checks at the block's ports

// verilator coverage_off
module tb_axi_check #(
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned ID_W = 5,
  parameter int unsigned DATA_W = 256,
  parameter int unsigned LITE_ADDR_W = 12,
  parameter int unsigned LITE_DATA_W = 32
) (
  input logic                     i_clk,
  input logic                     i_rst_n,

  // Memory master
  input logic                     awvalid,
  input logic                     awready,
  input logic [ID_W-1:0]          awid,
  input logic [ADDR_W-1:0]        awaddr,
  input logic [7:0]               awlen,
  input logic [2:0]               awsize,
  input logic [1:0]               awburst,
  input logic                     wvalid,
  input logic                     wready,
  input logic [DATA_W-1:0]        wdata,
  input logic [DATA_W/8-1:0]      wstrb,
  input logic                     wlast,
  input logic                     bvalid,
  input logic                     bready,
  input logic [ID_W-1:0]          bid,
  input logic [1:0]               bresp,
  input logic                     arvalid,
  input logic                     arready,
  input logic [ID_W-1:0]          arid,
  input logic [ADDR_W-1:0]        araddr,
  input logic [7:0]               arlen,
  input logic [2:0]               arsize,
  input logic [1:0]               arburst,
  input logic                     rvalid,
  input logic                     rready,
  input logic [ID_W-1:0]          rid,
  input logic [DATA_W-1:0]        rdata,
  input logic [1:0]               rresp,
  input logic                     rlast,

  // Register port
  input logic                     s_awvalid,
  input logic                     s_awready,
  input logic [LITE_ADDR_W-1:0]   s_awaddr,
  input logic                     s_wvalid,
  input logic                     s_wready,
  input logic [LITE_DATA_W-1:0]   s_wdata,
  input logic [LITE_DATA_W/8-1:0] s_wstrb,
  input logic                     s_bvalid,
  input logic                     s_bready,
  input logic [1:0]               s_bresp,
  input logic                     s_arvalid,
  input logic                     s_arready,
  input logic [LITE_ADDR_W-1:0]   s_araddr,
  input logic                     s_rvalid,
  input logic                     s_rready,
  input logic [LITE_DATA_W-1:0]   s_rdata,
  input logic [1:0]               s_rresp,

  input logic                     irq
);

  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned MAX_BEATS = 32;
  localparam int unsigned BEAT_SIZE = 5;
  localparam logic [1:0] INCR = 2'b01;

  wire aw_hs = awvalid && awready;
  wire w_hs = wvalid && wready;
  wire b_hs = bvalid && bready;
  wire ar_hs = arvalid && arready;
  wire r_hs = rvalid && rready;

  function automatic bit crosses_4k(logic [ADDR_W-1:0] addr, logic [7:0] len);
    return (int'(addr[11:5]) + int'(len)) > 127;
  endfunction

  // Outputs of the block in reset
  a_reset_quiet: assert property (@(posedge i_clk)
    !i_rst_n |-> !(awvalid || wvalid || bready || arvalid || rready || s_awready || s_wready
                   || s_bvalid || s_arready || s_rvalid || irq))
  else tb_pkg::fail("reset: a valid, ready or irq output of the block is high in reset");

  // No transfer in reset, and one can be taken in the first cycle after it
  logic rst_q;

  always @(posedge i_clk) rst_q <= i_rst_n;

  a_reset_no_handshake: assert property (@(posedge i_clk)
    !i_rst_n |-> !((awvalid && awready) || (wvalid && wready) || (bvalid && bready)
                   || (arvalid && arready) || (rvalid && rready) || (s_awvalid && s_awready)
                   || (s_wvalid && s_wready) || (s_bvalid && s_bready)
                   || (s_arvalid && s_arready) || (s_rvalid && s_rready)))
  else tb_pkg::fail("reset: a handshake completed in a reset cycle");

  a_first_cycle_taken: assert property (@(posedge i_clk)
    i_rst_n && rst_q === 1'b0 |-> s_arready && (!s_awvalid || s_awready)
                                  && (!s_wvalid || s_wready) && rready && bready)
  else tb_pkg::fail($sformatf("reset: transfer refused in the first cycle after reset (arready %0b, awvalid %0b awready %0b, wvalid %0b wready %0b, rready %0b, bready %0b)",
                              $sampled(s_arready), $sampled(s_awvalid), $sampled(s_awready),
                              $sampled(s_wvalid), $sampled(s_wready), $sampled(rready),
                              $sampled(bready)));

  a_ready_out_of_reset: assert property (@(posedge i_clk)
    i_rst_n |-> rready && bready)
  else tb_pkg::fail("axi: rready or bready low outside reset");

  a_known_controls: assert property (@(posedge i_clk)
    i_rst_n |-> !$isunknown({awvalid, wvalid, arvalid, rready, bready, s_awready, s_wready,
                              s_bvalid, s_arready, s_rvalid, irq}))
  else tb_pkg::fail("x: a valid, ready or irq output of the block is unknown");

  // Held requests
  a_ar_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst}))
  else tb_pkg::fail("axi: AR dropped or changed before ready");

  a_aw_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst}))
  else tb_pkg::fail("axi: AW dropped or changed before ready");

  a_w_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else tb_pkg::fail("axi: W dropped or changed before ready");

  a_r_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}))
  else tb_pkg::fail("axi: R dropped or changed before ready");

  a_b_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else tb_pkg::fail("axi: B dropped or changed before ready");

  a_payload_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((arvalid && $isunknown({arid, araddr, arlen, arsize, arburst}))
      || (awvalid && $isunknown({awid, awaddr, awlen, awsize, awburst}))
      || (wvalid && $isunknown({wstrb, wlast}))))
  else tb_pkg::fail("x: AXI request with unknown payload");

  // Burst shape
  a_ar_shape: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arvalid |-> int'(arlen) < MAX_BEATS && int'(arsize) == BEAT_SIZE && arburst == INCR)
  else tb_pkg::fail($sformatf("axi: AR burst len %0d size %0d type %0d", $sampled(arlen),
                             $sampled(arsize), $sampled(arburst)));

  a_aw_shape: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid |-> int'(awlen) < MAX_BEATS && int'(awsize) == BEAT_SIZE && awburst == INCR)
  else tb_pkg::fail($sformatf("axi: AW burst len %0d size %0d type %0d", $sampled(awlen),
                             $sampled(awsize), $sampled(awburst)));

  a_ar_4k: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arvalid |-> !crosses_4k(araddr, arlen))
  else tb_pkg::fail($sformatf("axi: AR at 0x%010h len %0d crosses 4 KiB", $sampled(araddr),
                             $sampled(arlen)));

  a_aw_4k: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid |-> !crosses_4k(awaddr, awlen))
  else tb_pkg::fail($sformatf("axi: AW at 0x%010h len %0d crosses 4 KiB", $sampled(awaddr),
                             $sampled(awlen)));

  // Write data of a started burst is never delayed by the block
  a_w_unbroken: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_hs && !wlast |=> wvalid)
  else tb_pkg::fail("axi: W burst paused by the master");

  // Register port holds
  a_s_aw_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_awvalid && !s_awready |=> s_awvalid && $stable(s_awaddr))
  else tb_pkg::fail("register port: AW dropped or changed before ready");

  a_s_w_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_wvalid && !s_wready |=> s_wvalid && $stable({s_wdata, s_wstrb}))
  else tb_pkg::fail("register port: W dropped or changed before ready");

  a_s_ar_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_arvalid && !s_arready |=> s_arvalid && $stable(s_araddr))
  else tb_pkg::fail("register port: AR dropped or changed before ready");

  a_s_b_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_bvalid && !s_bready |=> s_bvalid && $stable(s_bresp))
  else tb_pkg::fail("register port: B dropped or changed before ready");

  a_s_r_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_rvalid && !s_rready |=> s_rvalid && $stable({s_rdata, s_rresp}))
  else tb_pkg::fail("register port: R dropped or changed before ready");

  // Outstanding transactions, cleared by reset
  int unsigned rd_lens[IDS][$];
  int unsigned rd_beat[IDS];
  int unsigned wr_done[IDS];
  int unsigned aw_lens[$];
  int unsigned aw_ids[$];
  int unsigned w_bursts[$];
  int unsigned w_beats;
  int unsigned lite_writes_aw;
  int unsigned lite_writes_w;
  int unsigned lite_reads;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        rd_lens[id].delete();
        rd_beat[id] = 0;
        wr_done[id] = 0;
      end
      aw_lens.delete();
      aw_ids.delete();
      w_bursts.delete();
      w_beats = 0;
      lite_writes_aw = 0;
      lite_writes_w = 0;
      lite_reads = 0;
    end else begin

      // Read data belongs to an open burst and ends on its last beat
      if (rvalid && rd_lens[rid].size() == 0) begin
        tb_pkg::fail($sformatf("axi: R on ID %0d with no read outstanding", rid));
      end else if (r_hs) begin
        if (rlast !== (rd_beat[rid] == rd_lens[rid][0])) begin
          tb_pkg::fail($sformatf("axi: RLAST %0d on beat %0d of a %0d-beat burst on ID %0d",
                                 rlast, rd_beat[rid] + 1, rd_lens[rid][0] + 1, rid));
        end
        if (rd_beat[rid] == rd_lens[rid][0]) begin
          void'(rd_lens[rid].pop_front());
          rd_beat[rid] = 0;
        end else begin
          rd_beat[rid]++;
        end
      end
      if (ar_hs) rd_lens[arid].push_back(int'(arlen));

      // Write responses follow a completed burst of their ID
      if (bvalid && wr_done[bid] == 0) begin
        tb_pkg::fail($sformatf("axi: B on ID %0d with no completed write outstanding", bid));
      end else if (b_hs) begin
        wr_done[bid]--;
      end
      if (aw_hs) begin
        aw_lens.push_back(int'(awlen));
        aw_ids.push_back(int'(awid));
      end

      // Count W beats of each burst and pair the bursts with AW in order
      if (w_hs) begin
        w_beats++;
        if (w_beats > MAX_BEATS) tb_pkg::fail("axi: W burst runs past 32 beats without WLAST");
        if (wlast) begin
          w_bursts.push_back(w_beats);
          w_beats = 0;
        end
      end
      while (aw_lens.size() != 0 && w_bursts.size() != 0) begin
        int unsigned len;
        int unsigned beats;
        int unsigned id;
        len = aw_lens.pop_front();
        id = aw_ids.pop_front();
        beats = w_bursts.pop_front();
        if (beats != len + 1) begin
          tb_pkg::fail($sformatf("axi: W burst of %0d beats for AWLEN %0d", beats, len));
        end
        wr_done[id]++;
      end
      if (aw_lens.size() != 0 && w_beats > aw_lens[0] + 1) begin
        tb_pkg::fail($sformatf("axi: W beat %0d past AWLEN %0d without WLAST", w_beats,
                               aw_lens[0]));
      end

      // Register port responses follow their requests
      if (s_bvalid && (lite_writes_aw == 0 || lite_writes_w == 0)) begin
        tb_pkg::fail("register port: B with no write outstanding");
      end else if (s_bvalid && s_bready) begin
        lite_writes_aw--;
        lite_writes_w--;
      end
      if (s_rvalid && lite_reads == 0) begin
        tb_pkg::fail("register port: R with no read outstanding");
      end else if (s_rvalid && s_rready) begin
        lite_reads--;
      end
      if (s_awvalid && s_awready) lite_writes_aw++;
      if (s_wvalid && s_wready) lite_writes_w++;
      if (s_arvalid && s_arready) lite_reads++;
    end
  end

  // The status write of a job is presented only once every read of the job has
  // its data and every other write its response
  localparam logic [ID_W-1:0] STATUS_ID = '0;

  int unsigned job_writes_open;
  int unsigned reads_open;
  logic        status_aw_held;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_writes_open <= 0;
      reads_open <= 0;
      status_aw_held <= 1'b0;
    end else begin
      if (awvalid && awid == STATUS_ID && !status_aw_held
          && (job_writes_open != 0 || reads_open != 0)) begin
        tb_pkg::fail($sformatf("axi: status AW at 0x%010h presented with %0d writes without B and %0d reads without their last beat",
                               awaddr, job_writes_open, reads_open));
      end
      status_aw_held <= awvalid && !awready && awid == STATUS_ID;
      job_writes_open <= job_writes_open + int'(aw_hs && awid != STATUS_ID)
                         - int'(b_hs && bid != STATUS_ID);
      reads_open <= reads_open + int'(ar_hs) - int'(r_hs && rlast);
    end
  end

endmodule
