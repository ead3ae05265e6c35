// Ring writer in its first cycles after reset

module fv_lhr_wr_reset
  import ty_lhr_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_start,
    input logic                    i_stop,
    input logic                    i_halted,
    input logic [ AXI_ADDR_W-1:12] i_ring_base,
    input logic [ RING_SIZE_W-1:0] i_ring_size,
    input logic [RING_INDEX_W-1:0] i_rd_index,
    input logic                    i_src_valid,
    input logic                    i_src_flush,
    input rec_t                    i_src_rec,
    input logic                    i_m_axi_awready,
    input logic                    i_m_axi_wready,
    input logic                    i_m_axi_bvalid,
    input logic [             1:0] i_m_axi_bresp
);

  logic                  out_ready;
  logic                  rec_valid;
  logic                  rec_ready;
  rec_t                  rec;
  wr_stat_t              stat;
  cnt_evt_t              cnt;
  logic                  awvalid;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bready;

  // Output stage of the ranging unit, as the top connects it
  ty_skid #(
      .DATA_W($bits(rec_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_src_flush),
      .i_valid(i_src_valid),
      .o_ready(out_ready),
      .i_data (i_src_rec),
      .o_valid(rec_valid),
      .i_ready(rec_ready),
      .o_data (rec)
  );

  ty_lhr_wr u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_stop         (i_stop),
      .i_halted       (i_halted),
      .i_ring_base    (i_ring_base),
      .i_ring_size    (i_ring_size),
      .i_rd_index     (i_rd_index),
      .i_rec_valid    (rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec          (rec),
      .o_stat         (stat),
      .o_cnt          (cnt),
      .o_m_axi_awvalid(awvalid),
      .i_m_axi_awready(i_m_axi_awready),
      .o_m_axi_awid   (awid),
      .o_m_axi_awaddr (awaddr),
      .o_m_axi_awlen  (awlen),
      .o_m_axi_awsize (awsize),
      .o_m_axi_awburst(awburst),
      .o_m_axi_wvalid (wvalid),
      .i_m_axi_wready (i_m_axi_wready),
      .o_m_axi_wdata  (wdata),
      .o_m_axi_wstrb  (wstrb),
      .o_m_axi_wlast  (wlast),
      .i_m_axi_bvalid (i_m_axi_bvalid),
      .o_m_axi_bready (bready),
      .i_m_axi_bresp  (i_m_axi_bresp)
  );

  // Start in reset
  logic       past_valid = 1'b0;
  logic [1:0] since_reset;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    if (!i_rst_n) since_reset <= '0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

  // The read index copy and its second copy only gate a burst and size its room, and
  // its reset value reaches nothing else if no burst issues in the first two cycles
  always_ff @(posedge i_clk) begin
    if (past_valid && i_rst_n && since_reset == 2'd0) begin
      assert (!rec_valid);
      assert (u_wr.waiting_r == '0);
      assert (u_wr.col_flag_r == '0);
      assert (!u_wr.issue);
    end
    if (past_valid && i_rst_n && since_reset == 2'd1) begin
      assert (!u_wr.issue);
    end
  end

endmodule
