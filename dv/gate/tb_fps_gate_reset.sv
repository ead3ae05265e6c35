// Tychy-FPS reset from unknown values

module tb_fps_gate_reset;
  import ty_fps_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned IDLE_CYCLES = 64;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;

  logic                      s_awvalid = 1'b0;
  logic                      s_awready;
  logic [LITE_ADDR_W-1:0]    s_awaddr = '0;
  logic                      s_wvalid = 1'b0;
  logic                      s_wready;
  logic [LITE_DATA_W-1:0]    s_wdata = '0;
  logic                      s_bvalid;
  logic                      s_bready = 1'b1;
  logic [1:0]                s_bresp;
  logic                      s_arvalid = 1'b0;
  logic                      s_arready;
  logic [LITE_ADDR_W-1:0]    s_araddr = '0;
  logic                      s_rvalid;
  logic                      s_rready = 1'b1;
  logic [LITE_DATA_W-1:0]    s_rdata;
  logic [1:0]                s_rresp;

  logic                      m_arvalid;
  logic [AXI_ID_W-1:0]       m_arid;
  logic [AXI_ADDR_W-1:0]     m_araddr;
  logic [AXI_LEN_W-1:0]      m_arlen;
  logic [2:0]                m_arsize;
  logic [1:0]                m_arburst;
  logic                      m_rready;
  logic                      m_awvalid;
  logic [AXI_ID_W-1:0]       m_awid;
  logic [AXI_ADDR_W-1:0]     m_awaddr;
  logic [AXI_LEN_W-1:0]      m_awlen;
  logic [2:0]                m_awsize;
  logic [1:0]                m_awburst;
  logic                      m_wvalid;
  logic [AXI_DATA_W-1:0]     m_wdata;
  logic [AXI_STRB_W-1:0]     m_wstrb;
  logic                      m_wlast;
  logic                      m_bready;
  logic                      irq;

  logic [10:0]               controls;
  int unsigned               errors = 0;

  always #1 clk = ~clk;

  // Block under test, with the memory side idle and always ready
  ty_fps_top u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_s_axil_awvalid(s_awvalid),
    .o_s_axil_awready(s_awready),
    .i_s_axil_awaddr (s_awaddr),
    .i_s_axil_awprot (3'b000),
    .i_s_axil_wvalid (s_wvalid),
    .o_s_axil_wready (s_wready),
    .i_s_axil_wdata  (s_wdata),
    .i_s_axil_wstrb  (4'hF),
    .o_s_axil_bvalid (s_bvalid),
    .i_s_axil_bready (s_bready),
    .o_s_axil_bresp  (s_bresp),
    .i_s_axil_arvalid(s_arvalid),
    .o_s_axil_arready(s_arready),
    .i_s_axil_araddr (s_araddr),
    .i_s_axil_arprot (3'b000),
    .o_s_axil_rvalid (s_rvalid),
    .i_s_axil_rready (s_rready),
    .o_s_axil_rdata  (s_rdata),
    .o_s_axil_rresp  (s_rresp),
    .o_m_axi_arvalid (m_arvalid),
    .i_m_axi_arready (1'b1),
    .o_m_axi_arid    (m_arid),
    .o_m_axi_araddr  (m_araddr),
    .o_m_axi_arlen   (m_arlen),
    .o_m_axi_arsize  (m_arsize),
    .o_m_axi_arburst (m_arburst),
    .i_m_axi_rvalid  (1'b0),
    .o_m_axi_rready  (m_rready),
    .i_m_axi_rid     ('0),
    .i_m_axi_rdata   ('0),
    .i_m_axi_rresp   (2'b00),
    .i_m_axi_rlast   (1'b0),
    .o_m_axi_awvalid (m_awvalid),
    .i_m_axi_awready (1'b1),
    .o_m_axi_awid    (m_awid),
    .o_m_axi_awaddr  (m_awaddr),
    .o_m_axi_awlen   (m_awlen),
    .o_m_axi_awsize  (m_awsize),
    .o_m_axi_awburst (m_awburst),
    .o_m_axi_wvalid  (m_wvalid),
    .i_m_axi_wready  (1'b1),
    .o_m_axi_wdata   (m_wdata),
    .o_m_axi_wstrb   (m_wstrb),
    .o_m_axi_wlast   (m_wlast),
    .i_m_axi_bvalid  (1'b0),
    .o_m_axi_bready  (m_bready),
    .i_m_axi_bid     ('0),
    .i_m_axi_bresp   (2'b00),
    .o_irq           (irq)
  );

  assign controls = {m_arvalid, m_rready, m_awvalid, m_wvalid, m_bready, s_awready, s_wready,
                     s_bvalid, s_arready, s_rvalid, irq};

  // Report a control output that is unknown, or high in reset
  task automatic check_controls(string phase, bit in_reset);
    if ($isunknown(controls)) begin
      $error("%s: control outputs unknown (arvalid to irq): %b", phase, controls);
      errors++;
    end else if (in_reset && controls != '0) begin
      $error("%s: control outputs high in reset (arvalid to irq): %b", phase, controls);
      errors++;
    end
  endtask

  // Read one register. Handshakes are sampled at the falling edge.
  task automatic read_register(input logic [LITE_ADDR_W-1:0] address,
                               output logic [LITE_DATA_W-1:0] data,
                               output logic [1:0] response);
    @(negedge clk);
    s_arvalid = 1'b1;
    s_araddr  = address;
    #0.25;
    while (s_arready !== 1'b1) begin
      @(negedge clk);
      #0.25;
    end
    @(negedge clk);
    s_arvalid = 1'b0;
    #0.25;
    while (s_rvalid !== 1'b1) begin
      check_controls("register read", 1'b0);
      @(negedge clk);
      #0.25;
    end
    data = s_rdata;
    response = s_rresp;
  endtask

  initial begin
    logic [LITE_DATA_W-1:0] data;
    logic [1:0]             response;

    // Hold reset, then check the outputs in its last cycle
    $display("tb_fps_gate_reset: reset for %0d cycles from unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5;
    check_controls("last reset cycle", 1'b1);

    // Leave reset with every input idle, while the table clear runs
    @(negedge clk);
    rst_n = 1'b1;
    $display("tb_fps_gate_reset: reset released, %0d idle cycles", IDLE_CYCLES);
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(posedge clk);
      #0.5;
      check_controls($sformatf("idle cycle %0d", cycle), 1'b0);
    end

    // Read ID to see the register port answer
    read_register(REG_ID, data, response);
    if (data !== BLOCK_ID || response !== 2'b00) begin
      $error("ID read returned %h with response %b, expected %h", data, response, BLOCK_ID);
      errors++;
    end else begin
      $display("tb_fps_gate_reset: ID read returned %h", data);
    end

    if (errors == 0) $display("tb_fps_gate_reset: PASS");
    else $display("tb_fps_gate_reset: FAIL with %0d errors", errors);
    $finish;
  end

  // Bound the run
  initial begin
    #10000;
    $error("tb_fps_gate_reset: watchdog");
    $display("tb_fps_gate_reset: FAIL");
    $finish;
  end

endmodule
