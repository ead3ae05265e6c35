// Tychy-LHR registers

module ty_lhr_regs
  import ty_lhr_pkg::*;
(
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

    // Control to the units
    output cfg_t                    o_cfg,
    output logic                    o_enable,
    output logic                    o_start,
    output logic                    o_stop,
    output logic                    o_halted,
    output logic [RING_INDEX_W-1:0] o_rd_index,

    // Status from the units
    input logic     i_clearing,
    input logic     i_busy,
    input cnt_evt_t i_cnt,
    input wr_stat_t i_wr_stat,

    output logic o_irq
);

  localparam int unsigned WORD_W = LITE_DATA_W;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned STRB_W = LITE_DATA_W / BYTE_W;
  localparam int unsigned WORD_ADDR_W = LITE_ADDR_W - 2;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned CNT_INC_W = CHANNEL_W + 1;
  localparam int unsigned RING_BASE_HI_W = AXI_ADDR_W - 32;
  localparam int unsigned WEIGHT_LO_TAPS = STRB_W;

  // Word addresses
  localparam logic [WORD_ADDR_W-1:0] ADDR_ID = WORD_ADDR_W'(REG_ID >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_CTRL = WORD_ADDR_W'(REG_CTRL >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_STATUS = WORD_ADDR_W'(REG_STATUS >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_IRQ_STATUS = WORD_ADDR_W'(REG_IRQ_STATUS >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_IRQ_ENABLE = WORD_ADDR_W'(REG_IRQ_ENABLE >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_ERR_INDEX = WORD_ADDR_W'(REG_ERR_INDEX >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_CHAN_ENABLE = WORD_ADDR_W'(REG_CHAN_ENABLE >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_GATE_START = WORD_ADDR_W'(REG_GATE_START >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_BIN_SHIFT = WORD_ADDR_W'(REG_BIN_SHIFT >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_NUM_RETURNS = WORD_ADDR_W'(REG_NUM_RETURNS >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_WEIGHT_LO = WORD_ADDR_W'(REG_WEIGHT_LO >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_WEIGHT_HI = WORD_ADDR_W'(REG_WEIGHT_HI >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_THR_K = WORD_ADDR_W'(REG_THR_K >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_THR_FLOOR = WORD_ADDR_W'(REG_THR_FLOOR >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_RANGE_SCALE = WORD_ADDR_W'(REG_RANGE_SCALE >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_OUT_SHIFT = WORD_ADDR_W'(REG_OUT_SHIFT >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_RING_BASE_LO = WORD_ADDR_W'(REG_RING_BASE_LO >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_RING_BASE_HI = WORD_ADDR_W'(REG_RING_BASE_HI >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_RING_SIZE = WORD_ADDR_W'(REG_RING_SIZE >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_RING_WR = WORD_ADDR_W'(REG_RING_WR >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_RING_RD = WORD_ADDR_W'(REG_RING_RD >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_COUNTERS = WORD_ADDR_W'(REG_COUNTERS >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_CHAN_TABLE = WORD_ADDR_W'(REG_CHAN_TABLE >> 2);

  // Channel table: word address {1, channel, field}
  localparam int unsigned CHAN_FIELDS = 4;
  localparam int unsigned CHAN_FIELD_W = $clog2(CHAN_FIELDS);
  localparam int unsigned CHAN_SEL_W = CHANNEL_W + CHAN_FIELD_W;
  localparam logic [CHAN_FIELD_W-1:0] FIELD_RANGE_OFFSET = 2'd0;
  localparam logic [CHAN_FIELD_W-1:0] FIELD_AZ_OFFSET = 2'd1;
  localparam logic [CHAN_FIELD_W-1:0] FIELD_COS_EL = 2'd2;
  localparam logic [CHAN_FIELD_W-1:0] FIELD_SIN_EL = 2'd3;

  // CTRL, STATUS and IRQ bits
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_CNT_CLEAR = 1;
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_CLEARING = 1;
  localparam int unsigned STATUS_HALTED = 2;
  localparam int unsigned STATUS_ERR_RESP_LSB = 4;
  localparam int unsigned IRQ_COL_DONE = 0;
  localparam int unsigned IRQ_COL_DROP = 1;
  localparam int unsigned IRQ_ERROR = 2;
  localparam int unsigned IRQ_W = 3;

  // Reset values of the configuration
  localparam logic [CHANNELS-1:0] CHAN_ENABLE_RESET = '1;
  localparam logic [NUM_RETURNS_W-1:0] NUM_RETURNS_RESET = NUM_RETURNS_W'(RETURNS);
  localparam logic [RING_SIZE_W-1:0] RING_SIZE_RESET = RING_SIZE_W'(RING_SIZE_MIN);

  // Write requests
  logic                                         write_now;
  logic      [  WORD_ADDR_W-1:0]                write_addr;
  logic      [       WORD_W-1:0]                write_data;
  logic      [       STRB_W-1:0]                write_strb;
  logic      [       WORD_W-1:0]                write_mask;
  logic      [              1:0]                write_resp;
  logic      [NUM_RETURNS_W-1:0]                num_returns_word;
  logic      [  RING_SIZE_W-1:0]                ring_size_word;
  chan_cfg_t                                    chan_old;
  logic                                         write_mapped;
  logic                                         write_chan;
  logic                                         write_config;
  logic                                         write_illegal;
  logic                                         write_refused;
  logic                                         write_ok;
  logic                                         write_cfg;
  logic                                         start_now;
  logic                                         stop_now;

  // Read requests
  logic      [  WORD_ADDR_W-1:0]                read_addr;
  logic      [       WORD_W-1:0]                read_data;
  chan_cfg_t                                    read_chan;
  logic                                         read_counter_hit;
  logic      [       WORD_W-1:0]                read_counter;
  logic                                         read_chan_hit;
  logic                                         read_mapped;
  logic      [              1:0]                read_resp;

  // Control and status
  logic                                         enable_r;
  logic                                         start_r;
  logic                                         stop_r;
  logic                                         halted_r;
  logic      [              1:0]                err_resp_r;
  logic      [ RING_INDEX_W-1:0]                err_index_r;
  logic      [ RING_INDEX_W-1:0]                rd_index_r;
  logic                                         busy;
  logic                                         enable_set;
  logic                                         enable_clear;
  logic                                         cnt_clear;
  logic      [        IRQ_W-1:0]                irq_status_r;
  logic      [        IRQ_W-1:0]                irq_status_nxt;
  logic      [        IRQ_W-1:0]                irq_enable_r;
  logic      [        IRQ_W-1:0]                irq_enable_nxt;
  logic      [        IRQ_W-1:0]                irq_set;
  logic                                         irq_r;
  cfg_t                                         cfg_r;
  cfg_t                                         cfg_nxt;

  // Counters
  logic      [     COUNTERS-1:0][    CNT_W-1:0] cnt_r;
  logic      [     COUNTERS-1:0][CNT_INC_W-1:0] cnt_inc;

  // Configuration register at a word address, outside the channel table
  function automatic logic config_hit(logic [WORD_ADDR_W-1:0] addr);
    unique case (addr)
      ADDR_CHAN_ENABLE, ADDR_GATE_START, ADDR_BIN_SHIFT, ADDR_NUM_RETURNS, ADDR_WEIGHT_LO,
      ADDR_WEIGHT_HI, ADDR_THR_K, ADDR_THR_FLOOR, ADDR_RANGE_SCALE, ADDR_OUT_SHIFT,
      ADDR_RING_BASE_LO, ADDR_RING_BASE_HI, ADDR_RING_SIZE:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Busy is the OR of the units, the writer and the clear pass, with the start
  // pulse added so that no cycle between ENABLE and the clear pass reads idle
  assign busy = i_busy || i_clearing || i_wr_stat.busy || start_r;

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
      write_mask[BYTE_W*byte_idx+:BYTE_W] = {BYTE_W{write_strb[byte_idx]}};
    end
  end

  // Apply the byte strobes to a register's present value
  function automatic logic [WORD_W-1:0] merge(logic [WORD_W-1:0] old_value, logic [WORD_W-1:0] data,
                                              logic [WORD_W-1:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // Decode the write address
  assign write_chan = write_addr[WORD_ADDR_W-1:CHAN_SEL_W] ==
                      ADDR_CHAN_TABLE[WORD_ADDR_W-1:CHAN_SEL_W];

  always_comb begin
    write_mapped = 1'b1;
    if (!write_chan && !config_hit(write_addr)) begin
      unique case (write_addr)
        ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_ERR_INDEX,
        ADDR_RING_WR, ADDR_RING_RD:
        write_mapped = 1'b1;
        default: begin
          write_mapped = (write_addr >= ADDR_COUNTERS) &&
                         (write_addr < ADDR_COUNTERS + WORD_ADDR_W'(COUNTERS));
        end
      endcase
    end
  end

  // Refuse configuration while enabled, illegal values, and a start while busy
  assign write_config = write_chan || config_hit(write_addr);
  assign enable_set = (write_addr == ADDR_CTRL) && write_strb[0] && write_data[CTRL_ENABLE] &&
                      !enable_r;
  assign enable_clear = (write_addr == ADDR_CTRL) && write_strb[0] && !write_data[CTRL_ENABLE] &&
                        enable_r;

  assign num_returns_word = write_strb[0] ? write_data[NUM_RETURNS_W-1:0] : cfg_r.num_returns;
  assign ring_size_word = write_strb[0] ? write_data[RING_SIZE_W-1:0] : cfg_r.ring_size;

  always_comb begin
    write_illegal = 1'b0;
    if (write_addr == ADDR_NUM_RETURNS) begin
      write_illegal = (num_returns_word == '0) || (num_returns_word > NUM_RETURNS_W'(RETURNS));
    end
    if (write_addr == ADDR_RING_SIZE) begin
      write_illegal = (ring_size_word < RING_SIZE_W'(RING_SIZE_MIN)) ||
                      (ring_size_word > RING_SIZE_W'(RING_SIZE_MAX));
    end
  end

  assign write_refused = !write_mapped || (write_config && enable_r) || write_illegal ||
                         (enable_set && busy);
  assign write_ok = write_now && !write_refused;

  // A configuration write is refused only while enabled or for an illegal value, and a write to
  // CTRL only for a start while busy. The wide enables therefore skip the full decode of
  // write_ok, which would lie on the port's input path.
  assign write_cfg = write_now && !enable_r;
  assign start_now = write_now && enable_set && !busy;
  assign stop_now = write_now && enable_clear;
  assign cnt_clear = write_now && !(enable_set && busy) && (write_addr == ADDR_CTRL) &&
                     write_strb[0] && write_data[CTRL_CNT_CLEAR];

  assign write_resp = write_refused ? RESP_SLVERR : RESP_OKAY;

  // Configuration and channel table
  assign chan_old = cfg_r.chan[write_addr[CHAN_SEL_W-1:CHAN_FIELD_W]];

  always_comb begin
    cfg_nxt = cfg_r;
    if (write_cfg && write_chan) begin
      unique case (write_addr[CHAN_FIELD_W-1:0])
        FIELD_RANGE_OFFSET: begin
          cfg_nxt.chan[write_addr[CHAN_SEL_W-1:CHAN_FIELD_W]].range_offset = RANGE_OFFSET_W
              '(merge(WORD_W'(unsigned'(chan_old.range_offset)), write_data, write_mask));
        end
        FIELD_AZ_OFFSET: begin
          cfg_nxt.chan[write_addr[CHAN_SEL_W-1:CHAN_FIELD_W]].az_offset =
              AZ_W'(merge(WORD_W'(chan_old.az_offset), write_data, write_mask));
        end
        FIELD_COS_EL: begin
          cfg_nxt.chan[write_addr[CHAN_SEL_W-1:CHAN_FIELD_W]].cos_el =
              TRIG_W'(merge(WORD_W'(unsigned'(chan_old.cos_el)), write_data, write_mask));
        end
        FIELD_SIN_EL: begin
          cfg_nxt.chan[write_addr[CHAN_SEL_W-1:CHAN_FIELD_W]].sin_el =
              TRIG_W'(merge(WORD_W'(unsigned'(chan_old.sin_el)), write_data, write_mask));
        end
        default: ;
      endcase
    end else if (write_cfg) begin
      unique case (write_addr)
        ADDR_CHAN_ENABLE: begin
          cfg_nxt.chan_enable =
              CHANNELS'(merge(WORD_W'(cfg_r.chan_enable), write_data, write_mask));
        end
        ADDR_GATE_START: begin
          cfg_nxt.gate_start = TDC_W'(merge(WORD_W'(cfg_r.gate_start), write_data, write_mask));
        end
        ADDR_BIN_SHIFT: if (write_strb[0]) cfg_nxt.bin_shift = write_data[BIN_SHIFT_W-1:0];
        ADDR_NUM_RETURNS: if (!write_illegal) cfg_nxt.num_returns = num_returns_word;
        ADDR_WEIGHT_LO: begin
          for (int tap = 0; tap < WEIGHT_LO_TAPS; tap++) begin
            if (write_strb[tap]) cfg_nxt.weight[tap] = write_data[BYTE_W*tap+:WEIGHT_W];
          end
        end
        ADDR_WEIGHT_HI: begin
          for (int tap = WEIGHT_LO_TAPS; tap < TAPS; tap++) begin
            if (write_strb[tap-WEIGHT_LO_TAPS]) begin
              cfg_nxt.weight[tap] = write_data[BYTE_W*(tap-WEIGHT_LO_TAPS)+:WEIGHT_W];
            end
          end
        end
        ADDR_THR_K: if (write_strb[0]) cfg_nxt.thr_k = write_data[THR_K_W-1:0];
        ADDR_THR_FLOOR: begin
          cfg_nxt.thr_floor = THR_FLOOR_W'(merge(WORD_W'(cfg_r.thr_floor), write_data, write_mask));
        end
        ADDR_RANGE_SCALE: begin
          cfg_nxt.range_scale =
              RANGE_SCALE_W'(merge(WORD_W'(cfg_r.range_scale), write_data, write_mask));
        end
        ADDR_OUT_SHIFT: if (write_strb[0]) cfg_nxt.out_shift = write_data[OUT_SHIFT_W-1:0];
        ADDR_RING_BASE_LO: begin
          cfg_nxt.ring_base[31:PAGE_SHIFT] = merge({cfg_r.ring_base[31:PAGE_SHIFT], PAGE_SHIFT'(0)},
                                                   write_data, write_mask) [31:PAGE_SHIFT];
        end
        ADDR_RING_BASE_HI: begin
          if (write_strb[0]) cfg_nxt.ring_base[AXI_ADDR_W-1:32] = write_data[RING_BASE_HI_W-1:0];
        end
        ADDR_RING_SIZE: if (!write_illegal) cfg_nxt.ring_size = ring_size_word;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r             <= '0;
      cfg_r.chan_enable <= CHAN_ENABLE_RESET;
      cfg_r.num_returns <= NUM_RETURNS_RESET;
      cfg_r.ring_size   <= RING_SIZE_RESET;
    end else begin
      cfg_r <= cfg_nxt;
    end
  end

  // ENABLE, its pulses, the halt and the read index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r    <= 1'b0;
      start_r     <= 1'b0;
      stop_r      <= 1'b0;
      halted_r    <= 1'b0;
      err_resp_r  <= RESP_OKAY;
      err_index_r <= '0;
      rd_index_r  <= '0;
    end else begin
      start_r <= start_now;
      stop_r  <= stop_now;
      if (start_now || stop_now) enable_r <= enable_set;

      // Capture the first bus error; a start leaves the halt
      if (start_now) begin
        halted_r    <= 1'b0;
        err_resp_r  <= RESP_OKAY;
        err_index_r <= '0;
      end else if (i_wr_stat.error && !halted_r) begin
        halted_r    <= 1'b1;
        err_resp_r  <= i_wr_stat.error_resp;
        err_index_r <= i_wr_stat.wr_index;
      end

      if (start_now) rd_index_r <= '0;
      else if (write_now && write_addr == ADDR_RING_RD) begin
        rd_index_r <= merge(rd_index_r, write_data, write_mask);
      end
    end
  end

  // Interrupt status, hardware set wins over a clear
  assign irq_set[IRQ_COL_DONE] = i_wr_stat.col_done;
  assign irq_set[IRQ_COL_DROP] = i_cnt.dropped;
  assign irq_set[IRQ_ERROR] = i_wr_stat.error && !halted_r;

  always_comb begin
    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    if (write_now && write_strb[0] && write_addr == ADDR_IRQ_STATUS) begin
      irq_status_nxt = irq_status_r & ~write_data[IRQ_W-1:0];
    end
    if (write_now && write_strb[0] && write_addr == ADDR_IRQ_ENABLE) begin
      irq_enable_nxt = write_data[IRQ_W-1:0];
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

  assign o_irq = irq_r && i_rst_n;

  // Counters; a clear beats an increment
  assign cnt_inc[CNT_EVT_TAKEN] = CNT_INC_W'(i_cnt.evt_taken);
  assign cnt_inc[CNT_EVT_GATED] = CNT_INC_W'(i_cnt.evt_gated);
  assign cnt_inc[CNT_EVT_LOST] = CNT_INC_W'(i_cnt.evt_lost);
  assign cnt_inc[CNT_SHOTS] = CNT_INC_W'(i_cnt.shot);
  assign cnt_inc[CNT_COLUMNS] = CNT_INC_W'(i_cnt.column);
  assign cnt_inc[CNT_DROPPED] = CNT_INC_W'(i_cnt.dropped);
  assign cnt_inc[CNT_POINTS] = CNT_INC_W'(i_cnt.point);
  assign cnt_inc[CNT_SAT_CHANNELS] = i_cnt.sat_channels;
  assign cnt_inc[CNT_RING_WAIT] = CNT_INC_W'(i_cnt.ring_wait);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (cnt_clear) cnt_r[counter] <= '0;
        else cnt_r[counter] <= cnt_r[counter] + CNT_W'(cnt_inc[counter]);
      end
    end
  end

  // Read mux, from the values before this cycle's changes
  assign read_chan_hit = read_addr[WORD_ADDR_W-1:CHAN_SEL_W] ==
                         ADDR_CHAN_TABLE[WORD_ADDR_W-1:CHAN_SEL_W];
  assign read_chan = cfg_r.chan[read_addr[CHAN_SEL_W-1:CHAN_FIELD_W]];

  always_comb begin
    read_counter_hit = 1'b0;
    read_counter     = '0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (read_addr == ADDR_COUNTERS + WORD_ADDR_W'(counter)) begin
        read_counter_hit = 1'b1;
        read_counter     = cnt_r[counter];
      end
    end
  end

  always_comb begin
    read_data   = '0;
    read_mapped = 1'b1;
    if (read_chan_hit) begin
      unique case (read_addr[CHAN_FIELD_W-1:0])
        FIELD_RANGE_OFFSET: read_data = WORD_W'(unsigned'(read_chan.range_offset));
        FIELD_AZ_OFFSET: read_data = WORD_W'(read_chan.az_offset);
        FIELD_COS_EL: read_data = WORD_W'(unsigned'(read_chan.cos_el));
        FIELD_SIN_EL: read_data = WORD_W'(unsigned'(read_chan.sin_el));
        default: ;
      endcase
    end else if (read_counter_hit) begin
      read_data = read_counter;
    end else begin
      unique case (read_addr)
        ADDR_ID: read_data = BLOCK_ID;
        ADDR_CTRL: read_data = WORD_W'(enable_r);
        ADDR_STATUS: begin
          read_data[STATUS_BUSY] = busy;
          read_data[STATUS_CLEARING] = i_clearing || start_r;
          read_data[STATUS_HALTED] = halted_r;
          read_data[STATUS_ERR_RESP_LSB+:2] = err_resp_r;
        end
        ADDR_IRQ_STATUS: read_data = WORD_W'(irq_status_r);
        ADDR_IRQ_ENABLE: read_data = WORD_W'(irq_enable_r);
        ADDR_ERR_INDEX: read_data = err_index_r;
        ADDR_CHAN_ENABLE: read_data = WORD_W'(cfg_r.chan_enable);
        ADDR_GATE_START: read_data = WORD_W'(cfg_r.gate_start);
        ADDR_BIN_SHIFT: read_data = WORD_W'(cfg_r.bin_shift);
        ADDR_NUM_RETURNS: read_data = WORD_W'(cfg_r.num_returns);
        ADDR_WEIGHT_LO:
        read_data = {cfg_r.weight[3], cfg_r.weight[2], cfg_r.weight[1], cfg_r.weight[0]};
        ADDR_WEIGHT_HI: read_data = {8'd0, cfg_r.weight[6], cfg_r.weight[5], cfg_r.weight[4]};
        ADDR_THR_K: read_data = WORD_W'(cfg_r.thr_k);
        ADDR_THR_FLOOR: read_data = WORD_W'(cfg_r.thr_floor);
        ADDR_RANGE_SCALE: read_data = WORD_W'(cfg_r.range_scale);
        ADDR_OUT_SHIFT: read_data = WORD_W'(cfg_r.out_shift);
        ADDR_RING_BASE_LO: read_data = {cfg_r.ring_base[31:PAGE_SHIFT], PAGE_SHIFT'(0)};
        ADDR_RING_BASE_HI: read_data = WORD_W'(cfg_r.ring_base[AXI_ADDR_W-1:32]);
        ADDR_RING_SIZE: read_data = WORD_W'(cfg_r.ring_size);
        ADDR_RING_WR: read_data = i_wr_stat.wr_index;
        ADDR_RING_RD: read_data = rd_index_r;
        default: read_mapped = 1'b0;
      endcase
    end
  end

  assign read_resp = read_mapped ? RESP_OKAY : RESP_SLVERR;

  // Control outputs
  assign o_cfg = cfg_r;
  assign o_enable = enable_r;
  assign o_start = start_r;
  assign o_stop = stop_r;
  assign o_halted = halted_r;
  assign o_rd_index = rd_index_r;

`ifndef SYNTHESIS
  a_start_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_ok && enable_set |-> !i_wr_stat.error && !i_wr_stat.busy);
  a_config_static :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_r |=> $stable(cfg_r));
  a_ctrl_write_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_now == (write_ok && enable_set) && stop_now == (write_ok && enable_clear) &&
    cnt_clear == (write_ok && (write_addr == ADDR_CTRL) && write_strb[0] &&
                  write_data[CTRL_CNT_CLEAR]));
  a_plain_write_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_now && (write_addr == ADDR_RING_RD || write_addr == ADDR_IRQ_STATUS ||
                  write_addr == ADDR_IRQ_ENABLE) |-> write_ok);
  a_config_write_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_now && write_config |-> write_ok == (write_cfg && !write_illegal));
  a_start_stop_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(start_r && stop_r));
  a_irq_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_stat.col_done |=> irq_status_r[IRQ_COL_DONE]);
`endif

endmodule
