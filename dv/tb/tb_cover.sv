// Cover points of the test plan

module tb_cover
  import ty_pta_pkg::*;
(
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                flush,
  input logic                build_start,
  input logic                attn_start,
  input logic                o_irq,
  input logic                hash_full,
  input logic                walk_done,
  input logic                walk_overflow,
  input perf_evt_t           perf_evt,
  input ring_ctrl_t          ring_ctrl,
  input ring_stat_t          ring_stat,
  input logic                o_m_axi_arvalid,
  input logic                i_m_axi_arready,
  input logic [AXI_ID_W-1:0] o_m_axi_arid,
  input logic [7:0]          o_m_axi_arlen,
  input logic                  o_m_axi_awvalid,
  input logic                  i_m_axi_awready,
  input logic [AXI_ID_W-1:0]   o_m_axi_awid,
  input logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
  input logic [7:0]            o_m_axi_awlen,
  input logic                  o_m_axi_wvalid,
  input logic                  i_m_axi_wready,
  input logic                  o_m_axi_wlast,
  input logic                  i_m_axi_rvalid,
  input logic                  o_m_axi_rready,
  input logic [AXI_ID_W-1:0]   i_m_axi_rid,
  input logic [1:0]            i_m_axi_rresp,
  input logic                  i_m_axi_rlast,
  input logic                  i_m_axi_bvalid,
  input logic                  o_m_axi_bready,
  input logic [AXI_ID_W-1:0]   i_m_axi_bid,
  input logic [1:0]            i_m_axi_bresp,
  input logic                o_s_axil_rvalid,
  input logic [1:0]          o_s_axil_rresp
);

  localparam logic [AXI_ID_W-1:0] FILL_ID_BASE = AXI_ID_W'(16);
  localparam logic [AXI_ID_W-1:0] RECORD_ID = AXI_ID_W'(WR_OUT);

  default clocking @(posedge i_clk); endclocking
  default disable iff (!i_rst_n);

  // Jobs and ring
  c_build_job : cover property (build_start);
  c_attn_job : cover property (attn_start);
  c_interrupt : cover property ($rose(o_irq));
  c_error_flush : cover property ($rose(flush));
  c_abort_busy : cover property (ring_ctrl.abort && ring_stat.busy);
  c_resume_halted : cover property (ring_ctrl.resume && ring_stat.halted);
  c_status_write_failed : cover property (ring_stat.set_error && ring_stat.status_failed);
  c_register_slverr : cover property (o_s_axil_rvalid && o_s_axil_rresp == RESP_SLVERR);

  // Build job limits
  c_table_full : cover property (hash_full);
  c_pool_full : cover property (walk_done && walk_overflow);
  c_insert_stall : cover property (perf_evt.insert_stall);

  // Attention job
  c_capped_query : cover property (perf_evt.capped);
  c_mac_busy : cover property (perf_evt.mac_busy);
  c_full_page_fill : cover property (
    o_m_axi_arvalid && i_m_axi_arready && o_m_axi_arid >= FILL_ID_BASE && o_m_axi_arlen == 8'd31);
  c_longest_record : cover property (
    o_m_axi_awvalid && i_m_axi_awready && o_m_axi_awid == RECORD_ID && o_m_axi_awlen == 8'd6);

  // Memory traffic
  c_read_interleaved : cover property (
    i_m_axi_rvalid && o_m_axi_rready && !i_m_axi_rlast
    ##1 i_m_axi_rvalid && i_m_axi_rid != $past(i_m_axi_rid));
  c_write_stalled : cover property (o_m_axi_wvalid && !i_m_axi_wready);
  c_read_error : cover property (i_m_axi_rvalid && i_m_axi_rresp != RESP_OKAY);
  c_write_error : cover property (i_m_axi_bvalid && i_m_axi_bresp != RESP_OKAY);

  // Reset after the block has run
  c_reset_after_run : cover property (@(posedge i_clk) disable iff (1'b0) $fell(i_rst_n));

  // Reset under traffic
  // Traffic is counted at the ports. The condition is taken at the falling
  // edge, because a reset driven in the middle of a cycle gates the block's
  // valid outputs before the next rising edge could sample them.
  localparam int unsigned MANY_FILLS = 8;
  localparam int unsigned LONG_STALL = 256;
  localparam logic [AXI_ID_W-1:0] STATUS_ID = AXI_ID_W'(0);
  localparam logic [6:0] STATUS_OFFSET = 7'd96;

  int unsigned fill_bursts[1 << AXI_ID_W];
  int unsigned fills_open;
  int unsigned records_open;
  logic        w_burst_open;
  logic        aw_waiting;
  int unsigned write_stall;
  logic        many_fills_seen;
  logic        long_stall_seen;
  logic        status_issue_seen;

  wire record_waiting = (o_m_axi_wvalid && !i_m_axi_wready)
                        || (o_m_axi_awvalid && !i_m_axi_awready && o_m_axi_awid == RECORD_ID);
  wire records_in_flight = records_open != 0 || w_burst_open;
  wire fill_issued = o_m_axi_arvalid && i_m_axi_arready && o_m_axi_arid >= FILL_ID_BASE;
  wire fill_done = i_m_axi_rvalid && o_m_axi_rready && i_m_axi_rlast
                   && i_m_axi_rid >= FILL_ID_BASE;

  always_comb begin
    fills_open = 0;
    for (int id = int'(FILL_ID_BASE); id < (1 << AXI_ID_W); id++) begin
      fills_open += int'(fill_bursts[id] != 0);
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < (1 << AXI_ID_W); id++) fill_bursts[id] <= 0;
      records_open <= 0;
      w_burst_open <= 1'b0;
      aw_waiting <= 1'b0;
      write_stall <= 0;
    end else begin
      if (!(fill_issued && fill_done && o_m_axi_arid == i_m_axi_rid)) begin
        if (fill_issued) fill_bursts[o_m_axi_arid] <= fill_bursts[o_m_axi_arid] + 1;
        if (fill_done) fill_bursts[i_m_axi_rid] <= fill_bursts[i_m_axi_rid] - 1;
      end
      records_open <= records_open
                      + int'(o_m_axi_awvalid && i_m_axi_awready && o_m_axi_awid == RECORD_ID)
                      - int'(i_m_axi_bvalid && o_m_axi_bready && i_m_axi_bid == RECORD_ID);
      if (o_m_axi_wvalid && i_m_axi_wready) w_burst_open <= !o_m_axi_wlast;
      aw_waiting <= o_m_axi_awvalid && !i_m_axi_awready;
      write_stall <= record_waiting ? write_stall + 1 : 0;
    end
  end

  always @(negedge i_clk) begin
    many_fills_seen <= i_rst_n && fills_open >= MANY_FILLS && records_in_flight;
    long_stall_seen <= i_rst_n && record_waiting && write_stall + 1 >= LONG_STALL;
    status_issue_seen <= i_rst_n && o_m_axi_awvalid && !aw_waiting && o_m_axi_awid == STATUS_ID
                         && o_m_axi_awaddr[6:0] == STATUS_OFFSET;
  end

  c_reset_fills_outstanding : cover property (@(posedge i_clk) disable iff (1'b0)
    $fell(i_rst_n) && many_fills_seen);
  c_reset_write_backpressure : cover property (@(posedge i_clk) disable iff (1'b0)
    $fell(i_rst_n) && long_stall_seen);
  c_reset_status_write : cover property (@(posedge i_clk) disable iff (1'b0)
    $fell(i_rst_n) && status_issue_seen);

endmodule

bind ty_pta_top tb_cover u_cover (.*);
