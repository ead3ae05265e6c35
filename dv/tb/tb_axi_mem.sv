// AXI4 memory model

// verilator coverage_off
module tb_axi_mem #(
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned ID_W = 5,
  parameter int unsigned DATA_W = 256
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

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
  output logic [1:0]          o_bresp,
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
  output logic                o_rlast
);

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // IDs of the bus events logged for the checker
  localparam int unsigned STATUS_WRITE_ID = 0;
  localparam int unsigned SLOT_WRITE_ID = 1;
  localparam int unsigned RECORD_WRITE_ID = 3;
  localparam int unsigned POINT_READ_ID = 1;
  localparam int unsigned RANK_READ_ID = 2;

  typedef struct {
    int unsigned     id;
    longint unsigned beat_index;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;
  } rd_burst_t;

  typedef struct {
    int unsigned     id;
    longint unsigned beat_index;
    int unsigned     len;
    int unsigned     beat;
    bit              error;
  } wr_burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
  } wr_beat_t;

  typedef struct {
    int unsigned     id;
    bit              error;
    longint unsigned due;
  } wr_resp_t;

  // Memory profile
  longint unsigned rd_rng;
  longint unsigned wr_rng;
  int unsigned lat_min = 1;
  int unsigned lat_max = 8;
  int unsigned ar_bp = 0;
  int unsigned aw_bp = 0;
  int unsigned w_bp = 0;
  int unsigned r_gap = 0;
  int unsigned b_lat = 2;
  bit          ooo = 1'b0;

  initial begin
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("ar_bp=%d", ar_bp));
    void'($value$plusargs("aw_bp=%d", aw_bp));
    void'($value$plusargs("w_bp=%d", w_bp));
    void'($value$plusargs("r_gap=%d", r_gap));
    void'($value$plusargs("b_lat=%d", b_lat));
    void'($value$plusargs("ooo=%d", ooo));
    if (lat_max < lat_min) lat_max = lat_min;
    $display("MEM profile lat %0d..%0d ooo %0d ar_bp %0d aw_bp %0d w_bp %0d r_gap %0d b_lat %0d",
             lat_min, lat_max, ooo, ar_bp, aw_bp, w_bp, r_gap, b_lat);
    rd_rng = tb_rand_pkg::rng_init(64'd1);
    wr_rng = tb_rand_pkg::rng_init(64'd2);
  end

  // Outstanding traffic
  rd_burst_t rd_q[$];
  wr_burst_t aw_q[$];
  wr_beat_t  w_q[$];
  wr_resp_t  b_q[$];

  // Bus event state
  longint unsigned last_slot_write;
  longint unsigned count_start;
  bit              count_open;
  bit              count_done;
  bit              in_reset = 1'b1;

  // Registered channel outputs
  logic              awready_r;
  logic              wready_r;
  logic              arready_r;
  logic              rvalid_r;
  logic [ID_W-1:0]   rid_r;
  logic [DATA_W-1:0] rdata_r;
  logic [1:0]        rresp_r;
  logic              rlast_r;
  int unsigned       r_burst_pos;
  logic              bvalid_r;
  logic [ID_W-1:0]   bid_r;
  logic [1:0]        bresp_r;
  int unsigned       b_pos;
  int unsigned       hold_seen;
  int unsigned       hold_left;

  // Gate every valid and ready with reset. Ready is still drawn during reset,
  // so that it can be high in the first cycle after reset.
  assign o_awready = awready_r & i_rst_n;
  assign o_wready = wready_r & i_rst_n;
  assign o_arready = arready_r & i_rst_n;
  assign o_rvalid = rvalid_r & i_rst_n;
  assign o_rid = rid_r;
  assign o_rdata = rdata_r;
  assign o_rresp = rresp_r;
  assign o_rlast = rlast_r;
  assign o_bvalid = bvalid_r & i_rst_n;
  assign o_bid = bid_r;
  assign o_bresp = bresp_r;

  // Pick the next read burst to send a beat from
  // A burst is eligible when its latency has passed and it is the oldest of
  // its ID. In order mode only the oldest burst of all is eligible.
  function automatic int pick_read();
    int eligible[$];
    bit seen[int unsigned];
    if (rd_q.size() == 0) return -1;
    if (!ooo) return (rd_q[0].due <= tb_pkg::cycle) ? 0 : -1;
    foreach (rd_q[i]) begin
      if (!seen.exists(rd_q[i].id)) begin
        seen[rd_q[i].id] = 1'b1;
        if (rd_q[i].due <= tb_pkg::cycle) eligible.push_back(i);
      end
    end
    if (eligible.size() == 0) return -1;
    return eligible[tb_rand_pkg::rand_range(rd_rng, 0, eligible.size() - 1)];
  endfunction

  function automatic int pick_write_resp();
    int eligible[$];
    bit seen[int unsigned];
    if (b_q.size() == 0) return -1;
    if (!ooo) return (b_q[0].due <= tb_pkg::cycle) ? 0 : -1;
    foreach (b_q[i]) begin
      if (!seen.exists(b_q[i].id)) begin
        seen[b_q[i].id] = 1'b1;
        if (b_q[i].due <= tb_pkg::cycle) eligible.push_back(i);
      end
    end
    if (eligible.size() == 0) return -1;
    return eligible[tb_rand_pkg::rand_range(wr_rng, 0, eligible.size() - 1)];
  endfunction

  function automatic bit burst_error(longint unsigned beat_index, int unsigned len);
    for (int unsigned b = 0; b <= len; b++) begin
      if (tb_pkg::write_error((beat_index + longint'(b)) << 5)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Write channels: take AW and W, then write beats in AW order
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_pkg::dropped_wr_bursts += longint'(aw_q.size());
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      tb_pkg::hold_armed = 1'b0;
      hold_seen = 0;
      hold_left = 0;
      awready_r <= !tb_rand_pkg::chance(wr_rng, aw_bp);
      wready_r <= !tb_rand_pkg::chance(wr_rng, w_bp);
      bvalid_r <= 1'b0;
      bid_r <= '0;
      bresp_r <= OKAY;
    end else begin
      wr_burst_t burst;
      wr_beat_t beat;
      int pos;

      // Accept addresses and data
      if (i_awvalid && o_awready) begin
        burst.id = int'(i_awid);
        burst.beat_index = longint'(i_awaddr) >> 5;
        burst.len = int'(i_awlen);
        burst.beat = 0;
        burst.error = burst_error(burst.beat_index, burst.len);
        aw_q.push_back(burst);
        tb_pkg::wr_bursts[i_awid]++;
      end
      if (i_wvalid && o_wready) begin
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        w_q.push_back(beat);
      end

      // Drain data into memory
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        beat = w_q.pop_front();
        if (!aw_q[0].error) begin
          tb_pkg::mem_write(aw_q[0].beat_index + longint'(aw_q[0].beat), beat.data, beat.strb);
        end
        tb_pkg::wr_beats[aw_q[0].id]++;
        if (aw_q[0].id == SLOT_WRITE_ID) last_slot_write = tb_pkg::cycle;
        if (aw_q[0].beat == aw_q[0].len) begin
          wr_resp_t resp;
          resp.id = aw_q[0].id;
          resp.error = aw_q[0].error;
          resp.due = tb_pkg::cycle + longint'(b_lat);
          b_q.push_back(resp);
          void'(aw_q.pop_front());
        end else begin
          aw_q[0].beat++;
        end
      end

      // Retire an accepted response, then offer the next one
      if (o_bvalid && i_bready) begin
        tb_pkg::wr_resps[bid_r]++;
        b_q.delete(b_pos);
      end
      if (!o_bvalid || i_bready) begin
        pos = pick_write_resp();
        if (pos >= 0) begin
          bvalid_r <= 1'b1;
          bid_r <= ID_W'(b_q[pos].id);
          bresp_r <= b_q[pos].error ? SLVERR : OKAY;
          if (b_q[pos].error) tb_pkg::wr_errors++;
          b_pos <= pos;
        end else begin
          bvalid_r <= 1'b0;
        end
      end

      // Start a hold once enough bursts of the chosen ID have been taken
      if (tb_pkg::hold_armed && i_awvalid && o_awready && i_awid == ID_W'(tb_pkg::hold_id)) begin
        hold_seen++;
      end
      if (tb_pkg::hold_armed && hold_seen >= tb_pkg::hold_after) begin
        tb_pkg::hold_armed = 1'b0;
        hold_seen = 0;
        hold_left = tb_pkg::hold_cycles;
        $display("%s", $sformatf("MEM hold aw %0d w %0d for %0d cycles from cycle %0d",
                                 tb_pkg::hold_aw, tb_pkg::hold_w, hold_left, tb_pkg::cycle));
      end

      awready_r <= !tb_rand_pkg::chance(wr_rng, aw_bp) && !(hold_left != 0 && tb_pkg::hold_aw);
      wready_r <= !tb_rand_pkg::chance(wr_rng, w_bp) && !(hold_left != 0 && tb_pkg::hold_w);
      if (hold_left != 0) hold_left--;
    end
  end

  // Bus events for the checker
  // BCOUNT gives the record write responses so far at each status AW and at
  // each reset, so that the checker can count the responses of every job.
  // COUNTPASS gives, for each build, the first point read, the last slot map
  // write before the first rank read, and that rank read.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (!in_reset) begin
        tb_pkg::log_line($sformatf("BCOUNT reset 0x0 %0d", tb_pkg::wr_resps[RECORD_WRITE_ID]));
      end
      in_reset = 1'b1;
      count_open = 1'b0;
      count_done = 1'b0;
    end else begin
      in_reset = 1'b0;
      if (i_awvalid && o_awready && int'(i_awid) == STATUS_WRITE_ID) begin
        tb_pkg::log_line($sformatf("BCOUNT status 0x%010h %0d", i_awaddr,
                                   tb_pkg::wr_resps[RECORD_WRITE_ID]));
        count_open = 1'b0;
        count_done = 1'b0;
      end
      if (i_arvalid && o_arready && int'(i_arid) == POINT_READ_ID && !count_open
          && !count_done) begin
        count_open = 1'b1;
        count_start = tb_pkg::cycle;
        last_slot_write = tb_pkg::cycle;
      end
      if (i_arvalid && o_arready && int'(i_arid) == RANK_READ_ID && count_open) begin
        tb_pkg::log_line($sformatf("COUNTPASS %0d %0d %0d", count_start, last_slot_write,
                                   tb_pkg::cycle));
        count_open = 1'b0;
        count_done = 1'b1;
      end
    end
  end

  // Read channels
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_pkg::dropped_rd_bursts += longint'(rd_q.size());
      rd_q.delete();
      arready_r <= !tb_rand_pkg::chance(rd_rng, ar_bp);
      rvalid_r <= 1'b0;
      rid_r <= '0;
      rdata_r <= '0;
      rresp_r <= OKAY;
      rlast_r <= 1'b0;
    end else begin
      int pos;

      // Accept an address
      if (i_arvalid && o_arready) begin
        rd_burst_t burst;
        burst.id = int'(i_arid);
        burst.beat_index = longint'(i_araddr) >> 5;
        burst.len = int'(i_arlen);
        burst.beat = 0;
        burst.due = tb_pkg::cycle + longint'(tb_rand_pkg::rand_range(rd_rng, lat_min, lat_max));
        rd_q.push_back(burst);
        tb_pkg::rd_bursts[i_arid]++;
      end

      // Retire an accepted beat
      if (o_rvalid && i_rready) begin
        tb_pkg::rd_beats[rid_r]++;
        if (rd_q[r_burst_pos].beat == rd_q[r_burst_pos].len) begin
          rd_q.delete(r_burst_pos);
        end else begin
          rd_q[r_burst_pos].beat++;
        end
      end

      // Offer the next beat unless one is still waiting for ready
      if (!o_rvalid || i_rready) begin
        pos = tb_rand_pkg::chance(rd_rng, r_gap) ? -1 : pick_read();
        if (pos >= 0) begin
          longint unsigned beat_index;
          bit error;
          beat_index = rd_q[pos].beat_index + longint'(rd_q[pos].beat);
          error = tb_pkg::read_error(beat_index << 5);
          rvalid_r <= 1'b1;
          rid_r <= ID_W'(rd_q[pos].id);
          rdata_r <= error ? '0 : tb_pkg::mem_read(beat_index);
          rresp_r <= error ? SLVERR : OKAY;
          rlast_r <= rd_q[pos].beat == rd_q[pos].len;
          if (error) tb_pkg::rd_errors++;
          r_burst_pos <= pos;
        end else begin
          rvalid_r <= 1'b0;
          rlast_r <= 1'b0;
        end
      end

      arready_r <= !tb_rand_pkg::chance(rd_rng, ar_bp);
    end
  end

endmodule
