// Control and status registers

module ty_regs
  import ty_pta_pkg::*;
#(
  parameter bit BIAS_EN   = 1'b1,
  parameter bit RADIUS_EN = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,

  // AXI4-Lite slave
  input  logic                     i_s_axil_awvalid,
  output logic                     o_s_axil_awready,
  input  logic [  LITE_ADDR_W-1:0] i_s_axil_awaddr,
  input  logic                     i_s_axil_wvalid,
  output logic                     o_s_axil_wready,
  input  logic [  LITE_DATA_W-1:0] i_s_axil_wdata,
  input  logic [LITE_DATA_W/8-1:0] i_s_axil_wstrb,
  output logic                     o_s_axil_bvalid,
  input  logic                     i_s_axil_bready,
  output logic [              1:0] o_s_axil_bresp,
  input  logic                     i_s_axil_arvalid,
  output logic                     o_s_axil_arready,
  input  logic [  LITE_ADDR_W-1:0] i_s_axil_araddr,
  output logic                     o_s_axil_rvalid,
  input  logic                     i_s_axil_rready,
  output logic [  LITE_DATA_W-1:0] o_s_axil_rdata,
  output logic [              1:0] o_s_axil_rresp,

  // Command processor and units
  output ring_ctrl_t                   o_ctrl,
  input  ring_stat_t                   i_stat,
  input  perf_evt_t                    i_evt,
  input  logic       [OCCUPANCY_W-1:0] i_occupancy,
  input  logic       [            4:0] i_stash_high,
  output logic                         o_irq
);

  localparam int unsigned WORD_W = LITE_DATA_W;
  localparam int unsigned STRB_W = LITE_DATA_W / 8;
  localparam int unsigned REG_ADDR_W = LITE_ADDR_W - 2;
  localparam int unsigned PERF_COUNTERS = 7;
  localparam logic [WORD_W-1:0] BLOCK_ID = 32'h5459_0100;
  localparam int unsigned RING_BASE_LSB = 7;
  localparam int unsigned RING_BASE_HI_W = AXI_ADDR_W - 32;

  // Register word offsets
  typedef enum logic [REG_ADDR_W-1:0] {
    REG_ID                = 10'h000,
    REG_CONFIG            = 10'h001,
    REG_CTRL              = 10'h002,
    REG_STATUS            = 10'h003,
    REG_IRQ_STATUS        = 10'h004,
    REG_IRQ_ENABLE        = 10'h005,
    REG_RING_BASE_LO      = 10'h006,
    REG_RING_BASE_HI      = 10'h007,
    REG_RING_SIZE         = 10'h008,
    REG_RING_TAIL         = 10'h009,
    REG_RING_RELEASE      = 10'h00A,
    REG_RING_HEAD         = 10'h00B,
    REG_ERR_INFO          = 10'h00C,
    REG_ERR_HEAD          = 10'h00D,
    REG_PERF_BUSY         = 10'h010,
    REG_PERF_QUERIES      = 10'h011,
    REG_PERF_PAGE_FETCH   = 10'h012,
    REG_PERF_COORD_FETCH  = 10'h013,
    REG_PERF_MAC_BUSY     = 10'h014,
    REG_PERF_CAPPED       = 10'h015,
    REG_TABLE_OCCUPANCY   = 10'h016,
    REG_STASH_HIGH        = 10'h017,
    REG_PERF_INSERT_STALL = 10'h018
  } reg_e;

  // CTRL and IRQ bits
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_RESUME = 2;
  localparam int unsigned CTRL_PERF_CLEAR = 3;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_W = 2;

  // Performance counter slots
  typedef enum int unsigned {
    PERF_BUSY         = 0,
    PERF_QUERIES      = 1,
    PERF_PAGE_FETCH   = 2,
    PERF_COORD_FETCH  = 3,
    PERF_MAC_BUSY     = 4,
    PERF_CAPPED       = 5,
    PERF_INSERT_STALL = 6
  } perf_e;

  // Register requests
  logic                                  write_now;
  logic [    REG_ADDR_W-1:0]             write_addr;
  logic [        WORD_W-1:0]             write_data;
  logic [        STRB_W-1:0]             write_strb;
  logic [        WORD_W-1:0]             write_mask;
  logic                                  write_hit;
  logic [               1:0]             write_resp;
  logic [    REG_ADDR_W-1:0]             read_addr;
  logic [        WORD_W-1:0]             read_data;
  logic                                  read_hit;
  logic [               1:0]             read_resp;

  // Registers
  logic                                  enable_r;
  logic                                  abort_r;
  logic                                  resume_r;
  logic                                  perf_clear_r;
  logic [         IRQ_W-1:0]             irq_status_r;
  logic [         IRQ_W-1:0]             irq_status_nxt;
  logic [         IRQ_W-1:0]             irq_set;
  logic [         IRQ_W-1:0]             irq_enable_r;
  logic [         IRQ_W-1:0]             irq_enable_nxt;
  logic                                  irq_r;
  logic [  31:RING_BASE_LSB]             ring_base_lo_r;
  logic [RING_BASE_HI_W-1:0]             ring_base_hi_r;
  logic [   RING_LOG2_W-1:0]             ring_log2_r;
  logic [              31:0]             tail_r;
  logic [              31:0]             release_r;
  logic                                  ring_locked;
  logic [  31:RING_BASE_LSB]             base_lo_merged;

  logic [ PERF_COUNTERS-1:0]             perf_inc;
  logic [ PERF_COUNTERS-1:0][WORD_W-1:0] perf_r;

  // Apply the byte strobes to a register's old value
  function automatic logic [WORD_W-1:0] merge(logic [WORD_W-1:0] old_value, logic [WORD_W-1:0] data,
                                              logic [WORD_W-1:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // AXI4-Lite handshake
  ty_axil_slave #(
    .ADDR_W(LITE_ADDR_W),
    .DATA_W(LITE_DATA_W)
  ) u_axil (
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
    .o_wr_req        (write_now),
    .o_wr_addr       (write_addr),
    .o_wr_data       (write_data),
    .o_wr_strb       (write_strb),
    .i_wr_resp       (write_resp),
    .o_rd_addr       (read_addr),
    .i_rd_data       (read_data),
    .i_rd_resp       (read_resp),
    // verilator lint_off PINCONNECTEMPTY
    // No register has a side effect on read
    .o_rd_req        ()
    // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    for (int byte_idx = 0; byte_idx < STRB_W; byte_idx++) begin
      write_mask[8*byte_idx+:8] = {8{write_strb[byte_idx]}};
    end
  end

  // Decode the write address
  always_comb begin
    unique case (write_addr)
      REG_ID, REG_CONFIG, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_RING_BASE_LO,
      REG_RING_BASE_HI, REG_RING_SIZE, REG_RING_TAIL, REG_RING_RELEASE, REG_RING_HEAD, REG_ERR_INFO,
      REG_ERR_HEAD, REG_PERF_BUSY, REG_PERF_QUERIES, REG_PERF_PAGE_FETCH, REG_PERF_COORD_FETCH,
      REG_PERF_MAC_BUSY, REG_PERF_CAPPED, REG_TABLE_OCCUPANCY, REG_STASH_HIGH, REG_PERF_INSERT_STALL:
      write_hit = 1'b1;
      default: write_hit = 1'b0;
    endcase
  end

  assign write_resp = write_hit ? RESP_OKAY : RESP_SLVERR;

  // Ring geometry is frozen while the engine may use it
  assign ring_locked = enable_r || i_stat.busy;
  assign base_lo_merged = (ring_base_lo_r & ~write_mask[31:RING_BASE_LSB]) |
                          (write_data[31:RING_BASE_LSB] & write_mask[31:RING_BASE_LSB]);

  // Control registers and command pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      abort_r        <= 1'b0;
      resume_r       <= 1'b0;
      perf_clear_r   <= 1'b0;
      ring_base_lo_r <= '0;
      ring_base_hi_r <= '0;
      ring_log2_r    <= '0;
      tail_r         <= '0;
      release_r      <= '0;
    end else begin
      abort_r      <= 1'b0;
      resume_r     <= 1'b0;
      perf_clear_r <= 1'b0;
      if (write_now) begin
        unique case (write_addr)
          REG_CTRL: begin
            if (write_strb[0]) begin
              enable_r     <= write_data[CTRL_ENABLE];
              abort_r      <= write_data[CTRL_ABORT];
              resume_r     <= write_data[CTRL_RESUME];
              perf_clear_r <= write_data[CTRL_PERF_CLEAR];
            end
          end
          REG_RING_BASE_LO: begin
            if (!ring_locked) begin
              ring_base_lo_r <= base_lo_merged;
            end
          end
          REG_RING_BASE_HI: begin
            if (!ring_locked && write_strb[0]) ring_base_hi_r <= write_data[RING_BASE_HI_W-1:0];
          end
          REG_RING_SIZE: begin
            if (!ring_locked && write_strb[0]) ring_log2_r <= write_data[RING_LOG2_W-1:0];
          end
          REG_RING_TAIL: tail_r <= merge(tail_r, write_data, write_mask);
          REG_RING_RELEASE: release_r <= merge(release_r, write_data, write_mask);
          default: ;
        endcase
      end
    end
  end

  // Interrupt status, hardware set wins over a clear
  assign irq_set[IRQ_DONE]  = i_stat.set_done;
  assign irq_set[IRQ_ERROR] = i_stat.set_error;

  always_comb begin
    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    if (write_now && write_strb[0]) begin
      if (write_addr == REG_IRQ_STATUS) irq_status_nxt = irq_status_r & ~write_data[IRQ_W-1:0];
      if (write_addr == REG_IRQ_ENABLE) irq_enable_nxt = write_data[IRQ_W-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  assign o_irq                       = irq_r && i_rst_n;

  // Performance counters; a clear beats an increment
  assign perf_inc[PERF_BUSY]         = i_stat.busy;
  assign perf_inc[PERF_QUERIES]      = i_evt.query_done;
  assign perf_inc[PERF_PAGE_FETCH]   = i_evt.page_fetch;
  assign perf_inc[PERF_COORD_FETCH]  = i_evt.coord_fetch;
  assign perf_inc[PERF_MAC_BUSY]     = i_evt.mac_busy;
  assign perf_inc[PERF_CAPPED]       = i_evt.capped;
  assign perf_inc[PERF_INSERT_STALL] = i_evt.insert_stall;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_r <= '0;
    end else begin
      for (int counter = 0; counter < PERF_COUNTERS; counter++) begin
        if (perf_clear_r) perf_r[counter] <= '0;
        else if (perf_inc[counter]) perf_r[counter] <= perf_r[counter] + 1'b1;
      end
    end
  end

  // Read mux
  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    unique case (reg_e'(read_addr))
      REG_ID: read_data = BLOCK_ID;
      REG_CONFIG: read_data = {30'd0, RADIUS_EN, BIAS_EN};
      REG_CTRL: read_data = {31'd0, enable_r};
      REG_STATUS:
      read_data = {16'd0, i_stat.err_code, 5'd0, i_stat.table_valid, i_stat.halted, i_stat.busy};
      REG_IRQ_STATUS: read_data = WORD_W'(irq_status_r | irq_set);
      REG_IRQ_ENABLE: read_data = WORD_W'(irq_enable_r);
      REG_RING_BASE_LO: read_data = {ring_base_lo_r, RING_BASE_LSB'(0)};
      REG_RING_BASE_HI: read_data = WORD_W'(ring_base_hi_r);
      REG_RING_SIZE: read_data = WORD_W'(ring_log2_r);
      REG_RING_TAIL: read_data = tail_r;
      REG_RING_RELEASE: read_data = release_r;
      REG_RING_HEAD: read_data = i_stat.head;
      REG_ERR_INFO: read_data = {23'd0, i_stat.status_failed, i_stat.err_code};
      REG_ERR_HEAD: read_data = i_stat.err_head;
      REG_PERF_BUSY: read_data = perf_r[PERF_BUSY];
      REG_PERF_QUERIES: read_data = perf_r[PERF_QUERIES];
      REG_PERF_PAGE_FETCH: read_data = perf_r[PERF_PAGE_FETCH];
      REG_PERF_COORD_FETCH: read_data = perf_r[PERF_COORD_FETCH];
      REG_PERF_MAC_BUSY: read_data = perf_r[PERF_MAC_BUSY];
      REG_PERF_CAPPED: read_data = perf_r[PERF_CAPPED];
      REG_TABLE_OCCUPANCY: read_data = WORD_W'(i_occupancy);
      REG_STASH_HIGH: read_data = WORD_W'(i_stash_high);
      REG_PERF_INSERT_STALL: read_data = perf_r[PERF_INSERT_STALL];
      default: read_hit = 1'b0;
    endcase
  end

  assign read_resp = read_hit ? RESP_OKAY : RESP_SLVERR;

  // Ring control
  always_comb begin
    o_ctrl.enable        = enable_r;
    o_ctrl.abort         = abort_r;
    o_ctrl.resume        = resume_r;
    o_ctrl.ring_base     = {ring_base_hi_r, ring_base_lo_r, RING_BASE_LSB'(0)};
    o_ctrl.ring_log2     = ring_log2_r;
    o_ctrl.tail          = tail_r;
    o_ctrl.release_count = release_r;
  end

`ifndef SYNTHESIS
  a_irq_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stat.set_done |=> irq_status_r[IRQ_DONE]);
`endif

endmodule
