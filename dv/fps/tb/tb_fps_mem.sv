// Tychy-FPS memory model

// verilator coverage_off
module tb_fps_mem #(
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned ID_W = 4,
  parameter int unsigned DATA_W = 128
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  input  logic                i_arvalid,
  output logic                o_arready,
  input  logic [ID_W-1:0]     i_arid,
  input  logic [ADDR_W-1:0]   i_araddr,
  input  logic [7:0]          i_arlen,
  input  logic [2:0]          i_arsize,
  input  logic [1:0]          i_arburst,
  output logic                o_rvalid,
  input  logic                i_rready,
  output logic [ID_W-1:0]     o_rid,
  output logic [DATA_W-1:0]   o_rdata,
  output logic [1:0]          o_rresp,
  output logic                o_rlast,

  input  logic                i_awvalid,
  output logic                o_awready,
  input  logic [ID_W-1:0]     i_awid,
  input  logic [ADDR_W-1:0]   i_awaddr,
  input  logic [7:0]          i_awlen,
  input  logic [2:0]          i_awsize,
  input  logic [1:0]          i_awburst,
  input  logic                i_wvalid,
  output logic                o_wready,
  input  logic [DATA_W-1:0]   i_wdata,
  input  logic [DATA_W/8-1:0] i_wstrb,
  input  logic                i_wlast,
  output logic                o_bvalid,
  input  logic                i_bready,
  output logic [ID_W-1:0]     o_bid,
  output logic [1:0]          o_bresp
);

  import tb_fps_pkg::*;
  import tb_rand_pkg::*;

  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] INCR = 2'b01;
  localparam logic [1:0] OKAY = 2'b00;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     moved;
    int unsigned     index;
    int unsigned     job;
    longint unsigned due;
    logic [1:0]      resp;
  } burst_t;

  burst_t          rq[$];
  burst_t          wq[$];
  burst_t          bq[$];
  longint unsigned rng;

  initial begin
    rng = rng_init(3);
    o_arready = 1'b0;
    o_rvalid = 1'b0;
    o_rid = '0;
    o_rdata = '0;
    o_rresp = OKAY;
    o_rlast = 1'b0;
    o_awready = 1'b0;
    o_wready = 1'b0;
    o_bvalid = 1'b0;
    o_bid = '0;
    o_bresp = OKAY;
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("b_lat_min=%d", b_lat_min));
    void'($value$plusargs("b_lat_max=%d", b_lat_max));
    void'($value$plusargs("ar_bp=%d", ar_bp));
    void'($value$plusargs("aw_bp=%d", aw_bp));
    void'($value$plusargs("w_bp=%d", w_bp));
    void'($value$plusargs("r_gap=%d", r_gap));
    if (lat_max < lat_min) lat_max = lat_min;
    if (b_lat_max < b_lat_min) b_lat_max = b_lat_min;
  end

  function automatic void log_burst(string tag, burst_t burst, logic [1:0] resp);
    if (bursts_fd == 0) return;
    $fdisplay(bursts_fd, "%s %0d %0d %010h %0d %0d %0d", tag, burst.job, burst.index, burst.addr,
              burst.beats, resp, cycle);
  endfunction

  // Check an accepted AR or AW against the rules of the memory master
  function automatic void check_request(string channel, logic [ID_W-1:0] id,
                                        logic [ADDR_W-1:0] addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst);
    if (size != BEAT_SIZE) violation($sformatf("memory: %ssize %0d, not 4", channel, size));
    if (burst != INCR) violation($sformatf("memory: %sburst %0d, not INCR", channel, burst));
    if (id != '0) violation($sformatf("memory: %sid %0d, not 0", channel, id));
    if (int'(len) + 1 > MAX_BEATS) violation($sformatf("memory: %slen %0d", channel, len));
    if (addr[3:0] != '0) violation($sformatf("memory: %saddr %010h not on a beat", channel, addr));
    if (int'(addr[11:0]) + BEAT_BYTES * (int'(len) + 1) > 4096) begin
      violation($sformatf("memory: %s burst at %010h of %0d beats crosses 4 KiB", channel, addr,
                          len + 1));
    end
  endfunction

  function automatic beat_t read_beat(longint unsigned addr);
    if (!image.exists(addr >> 4)) begin
      violation($sformatf("memory: read of %010h, outside the input", addr));
      return '0;
    end
    return image[addr>>4];
  endfunction

  // Read channels
  always @(posedge i_clk) begin
    burst_t burst;
    if (!i_rst_n) begin
      foreach (rq[i]) log_burst("RD", rq[i], OKAY);
      rq.delete();
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_rlast <= 1'b0;
      rd_outstanding = 0;
    end else begin
      // Beat taken
      if (o_rvalid && i_rready) begin
        rq[0].moved++;
        rd_beats++;
        if (rq[0].moved == rq[0].beats) begin
          burst = rq.pop_front();
          log_burst("RL", burst, burst.resp);
        end
      end

      // Address
      if (i_arvalid && o_arready) begin
        check_request("ar", i_arid, i_araddr, i_arlen, i_arsize, i_arburst);
        burst.addr = longint'(i_araddr);
        burst.beats = int'(i_arlen) + 1;
        burst.moved = 0;
        burst.index = rd_bursts;
        burst.job = job_index;
        burst.due = cycle + rand_range(rng, lat_min, lat_max);
        burst.resp = OKAY;
        if ((rd_err_burst >= 0 && rd_bursts == rd_err_burst)
            || (rd_err_beat >= 0 && rd_err_beat >= longint'(rd_issued)
                && rd_err_beat < longint'(rd_issued) + longint'(burst.beats))) begin
          burst.resp = rd_err_resp;
          rd_err_burst = -1;
          rd_err_beat = -1;
        end
        rd_bursts++;
        rd_issued += burst.beats;
        rq.push_back(burst);
        log_burst("AR", burst, burst.resp);
        if (rq.size() > MAX_OUTSTANDING) begin
          violation($sformatf("memory: %0d read bursts outstanding", rq.size()));
        end
      end
      rd_outstanding = rq.size();

      // Next beat, in order, with random gaps
      if (!o_rvalid || i_rready) begin
        o_rvalid <= 1'b0;
        o_rlast <= 1'b0;
        if (rq.size() != 0 && rq[0].due <= cycle && !chance(rng, r_gap)) begin
          o_rvalid <= 1'b1;
          o_rid <= '0;
          o_rdata <= read_beat(rq[0].addr + longint'(BEAT_BYTES * rq[0].moved));
          o_rresp <= rq[0].resp;
          o_rlast <= rq[0].moved + 1 == rq[0].beats;
        end
      end
      o_arready <= !chance(rng, ar_bp);
    end
  end

  // Write channels
  always @(posedge i_clk) begin
    burst_t burst;
    if (!i_rst_n) begin
      foreach (wq[i]) log_burst("WD", wq[i], OKAY);
      foreach (bq[i]) log_burst("WD", bq[i], OKAY);
      wq.delete();
      bq.delete();
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_bvalid <= 1'b0;
      wr_outstanding = 0;
      w_mid_burst = 1'b0;
    end else begin
      // Response taken
      if (o_bvalid && i_bready) begin
        burst = bq.pop_front();
        log_burst("B", burst, burst.resp);
      end

      // Address
      if (i_awvalid && o_awready) begin
        check_request("aw", i_awid, i_awaddr, i_awlen, i_awsize, i_awburst);
        burst.addr = longint'(i_awaddr);
        burst.beats = int'(i_awlen) + 1;
        burst.moved = 0;
        burst.index = wr_bursts;
        burst.job = job_index;
        burst.due = 0;
        burst.resp = OKAY;
        if ((wr_err_burst >= 0 && wr_bursts == wr_err_burst)
            || (wr_err_beat >= 0 && wr_err_beat >= longint'(wr_issued)
                && wr_err_beat < longint'(wr_issued) + longint'(burst.beats))) begin
          burst.resp = wr_err_resp;
          wr_err_burst = -1;
          wr_err_beat = -1;
        end
        wr_bursts++;
        wr_issued += burst.beats;
        wq.push_back(burst);
        log_burst("AW", burst, burst.resp);
        if (wq.size() + bq.size() > MAX_OUTSTANDING) begin
          violation($sformatf("memory: %0d write bursts outstanding", wq.size() + bq.size()));
        end
      end

      // Data, never ahead of its address
      if (i_wvalid && wq.size() == 0) violation("memory: W presented before its AW");
      if (i_wvalid && o_wready && wq.size() != 0) begin
        longint unsigned addr;
        if (i_wstrb != '1) violation($sformatf("memory: wstrb %04h", i_wstrb));
        addr = wq[0].addr + longint'(BEAT_BYTES * wq[0].moved);
        image[addr>>4] = i_wdata;
        if (writes_fd != 0) begin
          $fdisplay(writes_fd, "W %0d %0d %010h %032h %0d", wq[0].job, wq[0].index, addr, i_wdata,
                    cycle);
        end
        wq[0].moved++;
        wr_beats++;
        if (i_wlast != (wq[0].moved == wq[0].beats)) begin
          violation($sformatf("memory: wlast %0d on beat %0d of %0d", i_wlast, wq[0].moved,
                              wq[0].beats));
        end
        if (wq[0].moved == wq[0].beats) begin
          burst = wq.pop_front();
          burst.due = cycle + rand_range(rng, b_lat_min, b_lat_max);
          bq.push_back(burst);
        end
      end
      wr_outstanding = wq.size() + bq.size();
      w_mid_burst = wq.size() != 0 && wq[0].moved != 0;

      // Responses in order
      if (!o_bvalid || i_bready) begin
        o_bvalid <= 1'b0;
        if (bq.size() != 0 && bq[0].due <= cycle) begin
          o_bvalid <= 1'b1;
          o_bid <= '0;
          o_bresp <= bq[0].resp;
        end
      end
      o_awready <= !chance(rng, aw_bp);
      o_wready <= wq.size() != 0 && !chance(rng, w_bp);
    end
  end

endmodule
