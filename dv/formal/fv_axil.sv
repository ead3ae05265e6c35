// AXI4-Lite slave harness

module fv_axil #(
  parameter  int unsigned ADDR_W      = 12,
  parameter  int unsigned DATA_W      = 32,
  localparam int unsigned STRB_W      = DATA_W / 8,
  localparam int unsigned WORD_ADDR_W = ADDR_W - $clog2(STRB_W)
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_s_axil_awvalid,
  input logic [ADDR_W-1:0] i_s_axil_awaddr,
  input logic              i_s_axil_wvalid,
  input logic [DATA_W-1:0] i_s_axil_wdata,
  input logic [STRB_W-1:0] i_s_axil_wstrb,
  input logic              i_s_axil_bready,
  input logic              i_s_axil_arvalid,
  input logic [ADDR_W-1:0] i_s_axil_araddr,
  input logic              i_s_axil_rready,
  input logic [       1:0] i_wr_resp,
  input logic [DATA_W-1:0] i_rd_data,
  input logic [       1:0] i_rd_resp
);

  logic                   o_s_axil_awready;
  logic                   o_s_axil_wready;
  logic                   o_s_axil_bvalid;
  logic [            1:0] o_s_axil_bresp;
  logic                   o_s_axil_arready;
  logic                   o_s_axil_rvalid;
  logic [     DATA_W-1:0] o_s_axil_rdata;
  logic [            1:0] o_s_axil_rresp;
  logic                   o_wr_req;
  logic [WORD_ADDR_W-1:0] o_wr_addr;
  logic [     DATA_W-1:0] o_wr_data;
  logic [     STRB_W-1:0] o_wr_strb;
  logic                   o_rd_req;
  logic [WORD_ADDR_W-1:0] o_rd_addr;

  // Unit under proof
  ty_axil_slave #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W)
  ) u_dut (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_s_axil_awvalid(i_s_axil_awvalid),
    .o_s_axil_awready(o_s_axil_awready),
    .i_s_axil_awaddr (i_s_axil_awaddr),
    .i_s_axil_wvalid (i_s_axil_wvalid),
    .o_s_axil_wready (o_s_axil_wready),
    .i_s_axil_wdata  (i_s_axil_wdata),
    .i_s_axil_wstrb  (i_s_axil_wstrb),
    .o_s_axil_bvalid (o_s_axil_bvalid),
    .i_s_axil_bready (i_s_axil_bready),
    .o_s_axil_bresp  (o_s_axil_bresp),
    .i_s_axil_arvalid(i_s_axil_arvalid),
    .o_s_axil_arready(o_s_axil_arready),
    .i_s_axil_araddr (i_s_axil_araddr),
    .o_s_axil_rvalid (o_s_axil_rvalid),
    .i_s_axil_rready (i_s_axil_rready),
    .o_s_axil_rdata  (o_s_axil_rdata),
    .o_s_axil_rresp  (o_s_axil_rresp),
    .o_wr_req        (o_wr_req),
    .o_wr_addr       (o_wr_addr),
    .o_wr_data       (o_wr_data),
    .o_wr_strb       (o_wr_strb),
    .i_wr_resp       (i_wr_resp),
    .o_rd_req        (o_rd_req),
    .o_rd_addr       (o_rd_addr),
    .i_rd_data       (i_rd_data),
    .i_rd_resp       (i_rd_resp)
  );

  // Properties, shared with the top-level testbenches
  tb_axil_props #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W)
  ) u_props (
    .*
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

endmodule
