// Tychy-FPS top-level testbench

// verilator coverage_off
module tb_fps_top;

  localparam int unsigned ADDR_W = ty_fps_pkg::AXI_ADDR_W;
  localparam int unsigned ID_W = ty_fps_pkg::AXI_ID_W;
  localparam int unsigned DATA_W = ty_fps_pkg::AXI_DATA_W;
  localparam int unsigned STRB_W = ty_fps_pkg::AXI_STRB_W;
  localparam int unsigned LEN_W = ty_fps_pkg::AXI_LEN_W;
  localparam int unsigned LITE_ADDR_W = ty_fps_pkg::LITE_ADDR_W;
  localparam int unsigned LITE_DATA_W = ty_fps_pkg::LITE_DATA_W;

  logic clk;
  logic rst_n;

  // Register port
  logic                     s_awvalid;
  logic                     s_awready;
  logic [LITE_ADDR_W-1:0]   s_awaddr;
  logic [2:0]               s_awprot;
  logic                     s_wvalid;
  logic                     s_wready;
  logic [LITE_DATA_W-1:0]   s_wdata;
  logic [LITE_DATA_W/8-1:0] s_wstrb;
  logic                     s_bvalid;
  logic                     s_bready;
  logic [1:0]               s_bresp;
  logic                     s_arvalid;
  logic                     s_arready;
  logic [LITE_ADDR_W-1:0]   s_araddr;
  logic [2:0]               s_arprot;
  logic                     s_rvalid;
  logic                     s_rready;
  logic [LITE_DATA_W-1:0]   s_rdata;
  logic [1:0]               s_rresp;

  // Memory master
  logic                     m_arvalid;
  logic                     m_arready;
  logic [ID_W-1:0]          m_arid;
  logic [ADDR_W-1:0]        m_araddr;
  logic [LEN_W-1:0]         m_arlen;
  logic [2:0]               m_arsize;
  logic [1:0]               m_arburst;
  logic                     m_rvalid;
  logic                     m_rready;
  logic [ID_W-1:0]          m_rid;
  logic [DATA_W-1:0]        m_rdata;
  logic [1:0]               m_rresp;
  logic                     m_rlast;
  logic                     m_awvalid;
  logic                     m_awready;
  logic [ID_W-1:0]          m_awid;
  logic [ADDR_W-1:0]        m_awaddr;
  logic [LEN_W-1:0]         m_awlen;
  logic [2:0]               m_awsize;
  logic [1:0]               m_awburst;
  logic                     m_wvalid;
  logic                     m_wready;
  logic [DATA_W-1:0]        m_wdata;
  logic [STRB_W-1:0]        m_wstrb;
  logic                     m_wlast;
  logic                     m_bvalid;
  logic                     m_bready;
  logic [ID_W-1:0]          m_bid;
  logic [1:0]               m_bresp;

  logic                     irq;

  // Clock and cycle count
  initial clk = 1'b0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    tb_fps_pkg::cycle <= tb_fps_pkg::cycle + 1;
    if (tb_fps_pkg::cycle % 100_000 == 0 && tb_fps_pkg::cycle != 0) begin
      $display("CYCLE %0d", tb_fps_pkg::cycle);
    end
  end

  // Block under test
  ty_fps_top u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_s_axil_awvalid(s_awvalid),
    .o_s_axil_awready(s_awready),
    .i_s_axil_awaddr (s_awaddr),
    .i_s_axil_awprot (s_awprot),
    .i_s_axil_wvalid (s_wvalid),
    .o_s_axil_wready (s_wready),
    .i_s_axil_wdata  (s_wdata),
    .i_s_axil_wstrb  (s_wstrb),
    .o_s_axil_bvalid (s_bvalid),
    .i_s_axil_bready (s_bready),
    .o_s_axil_bresp  (s_bresp),
    .i_s_axil_arvalid(s_arvalid),
    .o_s_axil_arready(s_arready),
    .i_s_axil_araddr (s_araddr),
    .i_s_axil_arprot (s_arprot),
    .o_s_axil_rvalid (s_rvalid),
    .i_s_axil_rready (s_rready),
    .o_s_axil_rdata  (s_rdata),
    .o_s_axil_rresp  (s_rresp),
    .o_m_axi_arvalid (m_arvalid),
    .i_m_axi_arready (m_arready),
    .o_m_axi_arid    (m_arid),
    .o_m_axi_araddr  (m_araddr),
    .o_m_axi_arlen   (m_arlen),
    .o_m_axi_arsize  (m_arsize),
    .o_m_axi_arburst (m_arburst),
    .i_m_axi_rvalid  (m_rvalid),
    .o_m_axi_rready  (m_rready),
    .i_m_axi_rid     (m_rid),
    .i_m_axi_rdata   (m_rdata),
    .i_m_axi_rresp   (m_rresp),
    .i_m_axi_rlast   (m_rlast),
    .o_m_axi_awvalid (m_awvalid),
    .i_m_axi_awready (m_awready),
    .o_m_axi_awid    (m_awid),
    .o_m_axi_awaddr  (m_awaddr),
    .o_m_axi_awlen   (m_awlen),
    .o_m_axi_awsize  (m_awsize),
    .o_m_axi_awburst (m_awburst),
    .o_m_axi_wvalid  (m_wvalid),
    .i_m_axi_wready  (m_wready),
    .o_m_axi_wdata   (m_wdata),
    .o_m_axi_wstrb   (m_wstrb),
    .o_m_axi_wlast   (m_wlast),
    .i_m_axi_bvalid  (m_bvalid),
    .o_m_axi_bready  (m_bready),
    .i_m_axi_bid     (m_bid),
    .i_m_axi_bresp   (m_bresp),
    .o_irq           (irq)
  );

  // Read burst with a beat taken, for resets aimed at the middle of a burst
  logic r_open;

  always @(posedge clk) begin
    if (!rst_n) r_open <= 1'b0;
    else if (m_rvalid && m_rready) r_open <= !m_rlast;
  end

  // Host and reset
  tb_fps_host #(
    .ADDR_W(LITE_ADDR_W),
    .DATA_W(LITE_DATA_W)
  ) u_host (
    .i_clk    (clk),
    .o_rst_n  (rst_n),
    .o_awvalid(s_awvalid),
    .i_awready(s_awready),
    .o_awaddr (s_awaddr),
    .o_awprot (s_awprot),
    .o_wvalid (s_wvalid),
    .i_wready (s_wready),
    .o_wdata  (s_wdata),
    .o_wstrb  (s_wstrb),
    .i_bvalid (s_bvalid),
    .o_bready (s_bready),
    .i_bresp  (s_bresp),
    .o_arvalid(s_arvalid),
    .i_arready(s_arready),
    .o_araddr (s_araddr),
    .o_arprot (s_arprot),
    .i_rvalid (s_rvalid),
    .o_rready (s_rready),
    .i_rdata  (s_rdata),
    .i_rresp  (s_rresp),
    .i_irq    (irq),
    .i_port_ar   (m_arvalid),
    .i_port_r_mid(m_rvalid && r_open),
    .i_port_aw   (m_awvalid),
    .i_port_b    (m_bvalid)
  );

  // Memory
  tb_fps_mem #(
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W),
    .DATA_W(DATA_W)
  ) u_mem (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_arvalid(m_arvalid),
    .o_arready(m_arready),
    .i_arid   (m_arid),
    .i_araddr (m_araddr),
    .i_arlen  (m_arlen),
    .i_arsize (m_arsize),
    .i_arburst(m_arburst),
    .o_rvalid (m_rvalid),
    .i_rready (m_rready),
    .o_rid    (m_rid),
    .o_rdata  (m_rdata),
    .o_rresp  (m_rresp),
    .o_rlast  (m_rlast),
    .i_awvalid(m_awvalid),
    .o_awready(m_awready),
    .i_awid   (m_awid),
    .i_awaddr (m_awaddr),
    .i_awlen  (m_awlen),
    .i_awsize (m_awsize),
    .i_awburst(m_awburst),
    .i_wvalid (m_wvalid),
    .o_wready (m_wready),
    .i_wdata  (m_wdata),
    .i_wstrb  (m_wstrb),
    .i_wlast  (m_wlast),
    .o_bvalid (m_bvalid),
    .i_bready (m_bready),
    .o_bid    (m_bid),
    .o_bresp  (m_bresp)
  );

  // Port checks
  tb_fps_check #(
    .ADDR_W     (ADDR_W),
    .DATA_W     (DATA_W),
    .LITE_ADDR_W(LITE_ADDR_W),
    .LITE_DATA_W(LITE_DATA_W)
  ) u_check (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .arvalid  (m_arvalid),
    .arready  (m_arready),
    .araddr   (m_araddr),
    .arlen    (m_arlen),
    .arsize   (m_arsize),
    .arburst  (m_arburst),
    .rvalid   (m_rvalid),
    .rready   (m_rready),
    .rlast    (m_rlast),
    .awvalid  (m_awvalid),
    .awready  (m_awready),
    .awaddr   (m_awaddr),
    .awlen    (m_awlen),
    .awsize   (m_awsize),
    .awburst  (m_awburst),
    .wvalid   (m_wvalid),
    .wready   (m_wready),
    .wdata    (m_wdata),
    .wstrb    (m_wstrb),
    .wlast    (m_wlast),
    .bvalid   (m_bvalid),
    .bready   (m_bready),
    .s_awvalid(s_awvalid),
    .s_awready(s_awready),
    .s_awaddr (s_awaddr),
    .s_wvalid (s_wvalid),
    .s_wready (s_wready),
    .s_wdata  (s_wdata),
    .s_bvalid (s_bvalid),
    .s_bready (s_bready),
    .s_bresp  (s_bresp),
    .s_arvalid(s_arvalid),
    .s_arready(s_arready),
    .s_araddr (s_araddr),
    .s_rvalid (s_rvalid),
    .s_rready (s_rready),
    .s_rdata  (s_rdata),
    .s_rresp  (s_rresp),
    .irq      (irq)
  );

endmodule

// Attach the register port properties to the shared slave
`ifndef GATE_NETLIST
bind ty_axil_slave tb_axil_props #(
  .ADDR_W(ADDR_W),
  .DATA_W(DATA_W)
) u_axil_props (
  .*
);
`endif
