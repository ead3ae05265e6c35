// Reset trigger on memory port traffic

// verilator coverage_off
module tb_reset_watch #(
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned ID_W = 5
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Trigger set by the host
  input  logic [3:0]        i_kind,
  input  logic [ADDR_W-1:0] i_address,
  input  int unsigned       i_threshold,
  input  int unsigned       i_after,
  output logic              o_fire,
  output int unsigned       o_fills,
  output int unsigned       o_records,
  output int unsigned       o_stall,
  output int unsigned       o_status_writes,

  // Memory master
  input  logic              awvalid,
  input  logic              awready,
  input  logic [ID_W-1:0]   awid,
  input  logic [ADDR_W-1:0] awaddr,
  input  logic              wvalid,
  input  logic              wready,
  input  logic              wlast,
  input  logic              bvalid,
  input  logic              bready,
  input  logic [ID_W-1:0]   bid,
  input  logic              arvalid,
  input  logic              arready,
  input  logic [ID_W-1:0]   arid,
  input  logic              rvalid,
  input  logic              rready,
  input  logic [ID_W-1:0]   rid,
  input  logic              rlast
);

  localparam logic [3:0] KIND_FILLS = 4'd1;
  localparam logic [3:0] KIND_STALL = 4'd2;
  localparam logic [3:0] KIND_ADDRESS = 4'd3;
  localparam logic [3:0] KIND_JOB_FIRST = 4'd4;
  localparam logic [3:0] KIND_AR = 4'd5;
  localparam logic [3:0] KIND_R_MID = 4'd6;
  localparam logic [3:0] KIND_AW = 4'd7;
  localparam logic [3:0] KIND_W_MID = 4'd8;
  localparam logic [3:0] KIND_B = 4'd9;
  localparam logic [ID_W-1:0] FETCH_ID = ID_W'(0);
  localparam logic [ID_W-1:0] STATUS_ID = ID_W'(0);
  localparam logic [ID_W-1:0] FILL_ID_FIRST = ID_W'(16);
  localparam logic [ID_W-1:0] RECORD_ID = ID_W'(3);

  int unsigned bursts_open[1 << ID_W];
  int unsigned fills_open;
  int unsigned records_open;
  int unsigned records_issued;
  logic        w_burst_open;
  int unsigned stall_run;

  // Read bursts with a beat taken, the first data read of a job, status AWs
  logic        r_open[1 << ID_W];
  logic        data_ar_due;
  logic        aw_held;
  int unsigned status_writes;

  wire fill_issued = arvalid && arready && arid >= FILL_ID_FIRST;
  wire fill_done = rvalid && rready && rlast && rid >= FILL_ID_FIRST;
  wire record_issued = awvalid && awready && awid == RECORD_ID;
  wire record_done = bvalid && bready && bid == RECORD_ID;

  // Output records waiting on the memory in this cycle
  wire record_waiting = (wvalid && !wready) || (awvalid && !awready && awid == RECORD_ID);
  wire records_in_flight = records_open != 0 || w_burst_open;

  // Fill trackers busy: fill IDs with a read burst open
  always_comb begin
    fills_open = 0;
    for (int id = int'(FILL_ID_FIRST); id < (1 << ID_W); id++) begin
      fills_open += int'(bursts_open[id] != 0);
    end
  end

  // Count open fills and records from the handshakes
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < (1 << ID_W); id++) bursts_open[id] <= 0;
      records_open <= 0;
      records_issued <= 0;
      w_burst_open <= 1'b0;
      stall_run <= 0;
      for (int id = 0; id < (1 << ID_W); id++) r_open[id] <= 1'b0;
      data_ar_due <= 1'b0;
      aw_held <= 1'b0;
      status_writes <= 0;
    end else begin
      if (fill_done && bursts_open[rid] == 0) tb_pkg::fail("watch: fill data with no fill open");
      if (record_done && records_open == 0) tb_pkg::fail("watch: record B with no record open");
      if (!(fill_issued && fill_done && arid == rid)) begin
        if (fill_issued) bursts_open[arid] <= bursts_open[arid] + 1;
        if (fill_done) bursts_open[rid] <= bursts_open[rid] - 1;
      end
      records_open <= records_open + int'(record_issued) - int'(record_done);
      records_issued <= records_issued + int'(record_issued);
      if (wvalid && wready) w_burst_open <= !wlast;
      stall_run <= record_waiting ? stall_run + 1 : 0;

      // Track the points that a reset can be aimed at
      if (rvalid && rready) r_open[rid] <= !rlast;
      if (arvalid && arready) data_ar_due <= arid == FETCH_ID;
      aw_held <= awvalid && !awready;
      if (awvalid && !aw_held && awid == STATUS_ID) status_writes <= status_writes + 1;
    end
  end

  // Condition in the current cycle
  always_comb begin
    case (i_kind)
      KIND_FILLS: o_fire = fills_open >= i_threshold && records_in_flight;
      KIND_STALL: o_fire = record_waiting && stall_run + 1 >= i_threshold;
      KIND_ADDRESS: o_fire = awvalid && awaddr == i_address;
      KIND_JOB_FIRST: o_fire = arvalid && arid != FETCH_ID && data_ar_due;
      KIND_AR: o_fire = arvalid;
      KIND_R_MID: o_fire = rvalid && r_open[rid];
      KIND_AW: o_fire = awvalid;
      KIND_W_MID: o_fire = w_burst_open;
      KIND_B: o_fire = bvalid;
      default: o_fire = 1'b0;
    endcase
    o_fire = o_fire && records_issued >= i_after && i_rst_n;
  end

  assign o_fills = fills_open;
  assign o_records = records_open;
  assign o_stall = record_waiting ? stall_run + 1 : 0;
  assign o_status_writes = status_writes;

endmodule
