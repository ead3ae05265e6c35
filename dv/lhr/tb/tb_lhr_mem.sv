// Tychy-LHR memory model

// verilator coverage_off
module tb_lhr_mem #(
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned ID_W = 4,
  parameter int unsigned DATA_W = 64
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
  output logic [1:0]          o_bresp
);

  import tb_lhr_pkg::*;
  import tb_rand_pkg::*;

  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam logic [1:0] OKAY = 2'b00;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     done_beats;
    int unsigned     index;
    longint unsigned aw_cycle;
    longint unsigned due;
    bit              error;
    bit              hold;
    int unsigned     aws_after;
    int unsigned     column_records;
    longint unsigned aw_first;
  } burst_t;

  burst_t          wq[$];
  burst_t          bq[$];
  longint unsigned rng;
  logic [1:0]      resp_q;
  longint unsigned aw_first;
  bit              aw_waiting;

  initial begin
    rng = rng_init(3);
    o_awready = 1'b0;
    o_wready = 1'b0;
    o_bvalid = 1'b0;
    o_bid = '0;
    o_bresp = OKAY;
    void'($value$plusargs("aw_bp=%d", aw_bp));
    void'($value$plusargs("w_bp=%d", w_bp));
    void'($value$plusargs("b_lat_min=%d", b_lat_min));
    void'($value$plusargs("b_lat_max=%d", b_lat_max));
    if (b_lat_max < b_lat_min) b_lat_max = b_lat_min;
  end

  function automatic void log_burst(string tag, burst_t burst, logic [1:0] resp);
    if (bursts_fd == 0) return;
    $fdisplay(bursts_fd, "%s %0d %0d %010h %0d %0d %0d %0d %0d %0d", tag, run_index,
              burst.index, burst.addr, burst.beats, resp, burst.aw_first, burst.aw_cycle, cycle,
              burst.column_records);
  endfunction

  // Check one accepted AW against the port rules and the ring
  function automatic void check_aw(burst_t burst);
    longint unsigned ring_bytes;
    longint unsigned first_slot;
    longint unsigned unread;
    if (i_awsize != 3'd3) fail($sformatf("memory: awsize %0d, not 3", i_awsize));
    if (i_awburst != 2'b01) fail($sformatf("memory: awburst %0d, not INCR", i_awburst));
    if (i_awid != '0) fail($sformatf("memory: awid %0d, not 0", i_awid));
    if (int'(i_awlen) + 1 > MAX_BEATS) fail($sformatf("memory: awlen %0d", i_awlen));
    if (i_awlen[0] != 1'b1) fail($sformatf("memory: %0d beats, not whole records", i_awlen + 1));
    if (i_awaddr[3:0] != '0) fail($sformatf("memory: awaddr %010h not on a record", i_awaddr));
    if (int'(i_awaddr[11:0]) + 8 * (int'(i_awlen) + 1) > 4096) begin
      fail($sformatf("memory: burst at %010h of %0d beats crosses 4 KiB", i_awaddr,
                     i_awlen + 1));
    end
    ring_bytes = 64'd16 << ring_bits;
    if (burst.addr < ring_base || burst.addr + 8 * burst.beats > ring_base + ring_bytes) begin
      fail($sformatf("memory: burst at %010h of %0d beats outside the ring", i_awaddr,
                     i_awlen + 1));
    end

    // Published records that the reader has not collected must not be written
    first_slot = (burst.addr - ring_base) >> 4;
    unread = unread_hi - unread_lo;
    for (int r = 0; r < int'(burst.beats / 2); r++) begin
      longint unsigned slot;
      slot = (first_slot + longint'(r)) & slot_mask();
      if (((slot - unread_lo) & slot_mask()) < unread) begin
        fail($sformatf("memory: burst at %010h overwrites published slot %0d, unread %0d..%0d",
                       burst.addr, slot, unread_lo, unread_hi));
      end
    end
  endfunction

  // Count the column records of a completed burst in the image
  function automatic int unsigned column_records(burst_t burst);
    int unsigned count;
    count = 0;
    for (int r = 0; r < int'(burst.beats / 2); r++) begin
      word_t high;
      high = image_read((burst.addr >> 3) + longint'(2 * r + 1));
      if (high[63:62] == 2'd1) count++;
    end
    return count;
  endfunction

  always @(posedge i_clk) begin
    bit aw_hs;
    bit w_hs;
    bit b_hs;
    burst_t burst;
    if (!i_rst_n) begin
      foreach (wq[i]) log_burst("D", wq[i], OKAY);
      foreach (bq[i]) log_burst("D", bq[i], OKAY);
      wq.delete();
      bq.delete();
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_bvalid <= 1'b0;
      outstanding = 0;
      held_ready = 1'b0;
      w_mid_burst = 1'b0;
      aw_waiting = 1'b0;
    end else begin
      // First cycle each AW is presented
      if (i_awvalid && !aw_waiting) aw_first = cycle;
      aw_waiting = i_awvalid && !o_awready;

      aw_hs = i_awvalid && o_awready;
      w_hs = i_wvalid && o_wready;
      b_hs = o_bvalid && i_bready;

      // Write response
      if (b_hs) begin
        burst = bq.pop_front();
        if (resp_q == OKAY && !error_seen) begin
          longint unsigned first_slot;
          first_slot = (burst.addr - ring_base) >> 4;
          for (int r = 0; r < int'(burst.beats / 2); r++) begin
            fresh[(first_slot + longint'(r)) & slot_mask()] = cycle;
          end
          okay_records += burst.beats / 2;
        end else if (resp_q != OKAY && !error_seen) begin
          error_seen = 1'b1;
          records_before_error = okay_records;
          event_line($sformatf("bus_error %0d %0d %0d %0d", run_index, burst.index, cycle,
                               records_before_error));
        end
        log_burst("B", burst, resp_q);
      end

      // Address
      if (aw_hs) begin
        burst.addr = longint'(i_awaddr);
        burst.beats = int'(i_awlen) + 1;
        burst.done_beats = 0;
        burst.index = run_bursts;
        burst.aw_cycle = cycle;
        burst.due = 0;
        burst.error = 1'b0;
        burst.hold = 1'b0;
        burst.aws_after = 0;
        burst.column_records = 0;
        burst.aw_first = aw_first;
        check_aw(burst);
        if (!enabled_since_reset) fail("memory: burst issued after a reset before ENABLE was set");
        if (err_burst >= 0 && run_bursts == err_burst) begin
          burst.error = 1'b1;
          burst.hold = err_hold;
          err_burst = -1;
        end
        run_bursts++;
        foreach (bq[i]) bq[i].aws_after++;
        foreach (wq[i]) wq[i].aws_after++;
        wq.push_back(burst);
        if (wq.size() + bq.size() > MAX_OUTSTANDING) begin
          fail($sformatf("memory: %0d bursts wait for a response", wq.size() + bq.size()));
        end
      end

      // Data, never ahead of its address
      if (i_wvalid && wq.size() == 0) fail("memory: W presented before its AW was accepted");
      if (w_hs && wq.size() != 0) begin
        if (i_wstrb != '1) fail($sformatf("memory: wstrb %02h", i_wstrb));
        image[(wq[0].addr >> 3) + longint'(wq[0].done_beats)] = i_wdata;
        wq[0].done_beats++;
        if (i_wlast != (wq[0].done_beats == wq[0].beats)) begin
          fail($sformatf("memory: wlast %0d on beat %0d of %0d", i_wlast, wq[0].done_beats,
                         wq[0].beats));
        end
        if (wq[0].done_beats == wq[0].beats) begin
          burst = wq.pop_front();
          burst.column_records = column_records(burst);
          if (err_column >= 0 && burst.column_records != 0
              && run_column_records + burst.column_records > err_column) begin
            burst.error = 1'b1;
            burst.hold = err_hold;
            err_column = -1;
          end
          run_column_records += burst.column_records;
          burst.due = cycle + rand_range(rng, b_lat_min, b_lat_max);
          bq.push_back(burst);
        end
      end
      outstanding = wq.size() + bq.size();
      held_ready = bq.size() != 0 && bq[0].due <= cycle && !bq[0].hold;
      w_mid_burst = wq.size() != 0 && wq[0].done_beats != 0;

      // Ready for the next cycle
      o_awready <= !chance(rng, aw_bp);
      o_wready <= wq.size() != 0 && !chance(rng, w_bp);

      // Responses in order; a held error waits until a later burst is in flight, and while
      // every response is held the host can release the oldest in a chosen cycle
      if (!o_bvalid || b_hs) begin
        o_bvalid <= 1'b0;
        if (bq.size() != 0 && bq[0].due <= cycle
            && (!b_hold || (b_release_at != 0 && cycle + 1 == b_release_at))
            && !(bq[0].hold && bq[0].aws_after == 0)) begin
          logic [1:0] resp;
          resp = OKAY;
          if (bq[0].error || err_next) resp = err_resp;
          err_next = 1'b0;
          o_bvalid <= 1'b1;
          o_bresp <= resp;
          o_bid <= ID_W'(rand_range(rng, 0, (1 << ID_W) - 1));
          resp_q = resp;
        end
      end
    end
  end

endmodule
