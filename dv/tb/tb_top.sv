// Tychy-PTA top-level testbench

// verilator coverage_off
module tb_top #(
  parameter bit BIAS_EN = 1'b1,
  parameter bit RADIUS_EN = 1'b1
);

  localparam int unsigned ADDR_W = ty_pta_pkg::AXI_ADDR_W;
  localparam int unsigned ID_W = ty_pta_pkg::AXI_ID_W;
  localparam int unsigned DATA_W = ty_pta_pkg::AXI_DATA_W;
  localparam int unsigned STRB_W = ty_pta_pkg::AXI_STRB_W;
  localparam int unsigned LITE_ADDR_W = ty_pta_pkg::LITE_ADDR_W;
  localparam int unsigned LITE_DATA_W = ty_pta_pkg::LITE_DATA_W;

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
  logic                     m_awvalid;
  logic                     m_awready;
  logic [ID_W-1:0]          m_awid;
  logic [ADDR_W-1:0]        m_awaddr;
  logic [7:0]               m_awlen;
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
  logic                     m_arvalid;
  logic                     m_arready;
  logic [ID_W-1:0]          m_arid;
  logic [ADDR_W-1:0]        m_araddr;
  logic [7:0]               m_arlen;
  logic [2:0]               m_arsize;
  logic [1:0]               m_arburst;
  logic                     m_rvalid;
  logic                     m_rready;
  logic [ID_W-1:0]          m_rid;
  logic [DATA_W-1:0]        m_rdata;
  logic [1:0]               m_rresp;
  logic                     m_rlast;

  logic                     irq;

  // Reset trigger
  logic [3:0]               watch_kind;
  logic [ADDR_W-1:0]        watch_address;
  int unsigned              watch_threshold;
  int unsigned              watch_after;
  logic                     watch_fire;
  int unsigned              watch_fills;
  int unsigned              watch_records;
  int unsigned              watch_stall;
  int unsigned              watch_status_writes;

  // Clock, cycle count and watchdog
  longint unsigned max_cycles = 64'd5_000_000;

  initial begin
    clk = 1'b0;
    void'($value$plusargs("max_cycles=%d", max_cycles));
  end

  always #1 clk = ~clk;

  always @(posedge clk) begin
    tb_pkg::cycle <= tb_pkg::cycle + 1;
    if (tb_pkg::cycle >= max_cycles) tb_pkg::fail("watchdog");
    if (tb_pkg::cycle % 100_000 == 0 && tb_pkg::cycle != 0) $display("CYCLE %0d", tb_pkg::cycle);
  end

  // Block under test. The synthesized netlist has its parameters built in.
`ifdef GATE_NETLIST
  ty_pta_top u_dut (
`else
  ty_pta_top #(
    .BIAS_EN  (BIAS_EN),
    .RADIUS_EN(RADIUS_EN)
  ) u_dut (
`endif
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
    .o_irq           (irq)
  );

  // Host
  tb_host #(
    .ADDR_W    (LITE_ADDR_W),
    .DATA_W    (LITE_DATA_W),
    .MEM_ADDR_W(ADDR_W)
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
    .o_watch_kind     (watch_kind),
    .o_watch_address  (watch_address),
    .o_watch_threshold(watch_threshold),
    .o_watch_after    (watch_after),
    .i_watch_fire     (watch_fire),
    .i_watch_fills    (watch_fills),
    .i_watch_records  (watch_records),
    .i_watch_stall    (watch_stall),
    .i_watch_status_writes(watch_status_writes)
  );

  // Reset trigger
  tb_reset_watch #(
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
  ) u_watch (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_kind     (watch_kind),
    .i_address  (watch_address),
    .i_threshold(watch_threshold),
    .i_after    (watch_after),
    .o_fire     (watch_fire),
    .o_fills    (watch_fills),
    .o_records  (watch_records),
    .o_stall    (watch_stall),
    .o_status_writes(watch_status_writes),
    .awvalid    (m_awvalid),
    .awready    (m_awready),
    .awid       (m_awid),
    .awaddr     (m_awaddr),
    .wvalid     (m_wvalid),
    .wready     (m_wready),
    .wlast      (m_wlast),
    .bvalid     (m_bvalid),
    .bready     (m_bready),
    .bid        (m_bid),
    .arvalid    (m_arvalid),
    .arready    (m_arready),
    .arid       (m_arid),
    .rvalid     (m_rvalid),
    .rready     (m_rready),
    .rid        (m_rid),
    .rlast      (m_rlast)
  );

  // Memory
  tb_axi_mem #(
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W),
    .DATA_W(DATA_W)
  ) u_mem (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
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
    .o_bresp  (m_bresp),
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
    .o_rlast  (m_rlast)
  );

  // Protocol checks
  tb_axi_check #(
    .ADDR_W     (ADDR_W),
    .ID_W       (ID_W),
    .DATA_W     (DATA_W),
    .LITE_ADDR_W(LITE_ADDR_W),
    .LITE_DATA_W(LITE_DATA_W)
  ) u_check (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .awvalid  (m_awvalid),
    .awready  (m_awready),
    .awid     (m_awid),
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
    .bid      (m_bid),
    .bresp    (m_bresp),
    .arvalid  (m_arvalid),
    .arready  (m_arready),
    .arid     (m_arid),
    .araddr   (m_araddr),
    .arlen    (m_arlen),
    .arsize   (m_arsize),
    .arburst  (m_arburst),
    .rvalid   (m_rvalid),
    .rready   (m_rready),
    .rid      (m_rid),
    .rdata    (m_rdata),
    .rresp    (m_rresp),
    .rlast    (m_rlast),
    .s_awvalid(s_awvalid),
    .s_awready(s_awready),
    .s_awaddr (s_awaddr),
    .s_wvalid (s_wvalid),
    .s_wready (s_wready),
    .s_wdata  (s_wdata),
    .s_wstrb  (s_wstrb),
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
