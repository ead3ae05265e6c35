// Tychy-FPS registers

module ty_fps_regs
  import ty_fps_pkg::*;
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

    // Job and its pulses
    output job_t o_job,
    output logic o_start,
    output logic o_abort,

    // Status from control
    input logic     i_busy,
    input phase_e   i_phase,
    input logic     i_clearing,
    input logic     i_job_end,
    input err_e     i_job_error,
    input logic     i_job_aborted,
    input result_t  i_result,
    input cnt_evt_t i_cnt_evt,

    output logic o_irq
);

  localparam int unsigned WORD_W = LITE_DATA_W;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned STRB_W = LITE_DATA_W / BYTE_W;
  localparam int unsigned WORD_ADDR_W = LITE_ADDR_W - 2;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned CNT_INC_W = 2;
  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - 32;
  localparam int unsigned READ_WORDS = 64;
  localparam int unsigned READ_SEL_W = $clog2(READ_WORDS);

  // Word addresses
  localparam logic [WORD_ADDR_W-1:0] ADDR_ID = WORD_ADDR_W'(REG_ID >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_CTRL = WORD_ADDR_W'(REG_CTRL >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_STATUS = WORD_ADDR_W'(REG_STATUS >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_IRQ_STATUS = WORD_ADDR_W'(REG_IRQ_STATUS >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_IRQ_ENABLE = WORD_ADDR_W'(REG_IRQ_ENABLE >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_MODE = WORD_ADDR_W'(REG_MODE >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_COUNT = WORD_ADDR_W'(REG_COUNT >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_START_INDEX = WORD_ADDR_W'(REG_START_INDEX >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_SAMPLES = WORD_ADDR_W'(REG_SAMPLES >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_IN_ADDR_LO = WORD_ADDR_W'(REG_IN_ADDR_LO >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_IN_ADDR_HI = WORD_ADDR_W'(REG_IN_ADDR_HI >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_VOX_ADDR_LO = WORD_ADDR_W'(REG_VOX_ADDR_LO >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_VOX_ADDR_HI = WORD_ADDR_W'(REG_VOX_ADDR_HI >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_SMP_ADDR_LO = WORD_ADDR_W'(REG_SMP_ADDR_LO >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_SMP_ADDR_HI = WORD_ADDR_W'(REG_SMP_ADDR_HI >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_RES_VOXELS = WORD_ADDR_W'(REG_RES_VOXELS >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_RES_SAMPLES = WORD_ADDR_W'(REG_RES_SAMPLES >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_RES_FLAGS = WORD_ADDR_W'(REG_RES_FLAGS >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_COUNTERS = WORD_ADDR_W'(REG_COUNTERS >> 2);

  // Register fields
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_CLEARING = 1;
  localparam int unsigned STATUS_ABORTED = 2;
  localparam int unsigned STATUS_PHASE_LSB = 4;
  localparam int unsigned STATUS_ERROR_LSB = 8;
  localparam int unsigned MODE_MODE_LSB = 0;
  localparam int unsigned MODE_MEAN = 4;
  localparam int unsigned MODE_EDGE_LSB = 8;
  localparam int unsigned MODE_STRIDE_LSB = 16;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_W = 2;
  localparam int unsigned FLAG_SHORT = 0;

  // Write requests
  logic                                     write_now;
  logic    [WORD_ADDR_W-1:0]                write_addr;
  logic    [     WORD_W-1:0]                write_data;
  logic    [     STRB_W-1:0]                write_strb;
  logic    [     WORD_W-1:0]                write_mask;
  logic    [            1:0]                write_resp;
  logic                                     write_mapped;
  logic                                     write_job;
  logic                                     write_ctrl;
  logic                                     write_start;
  logic                                     write_refused;
  logic                                     write_ok;
  logic                                     write_job_ok;
  logic    [     WORD_W-1:0]                mode_word;

  // Read requests
  logic                                     read_req;
  logic    [WORD_ADDR_W-1:0]                read_addr;
  logic    [     WORD_W-1:0]                read_data;
  logic    [ READ_WORDS-1:0][   WORD_W-1:0] read_words;
  logic    [ READ_WORDS-1:0]                read_hits;
  logic                                     read_low;
  logic                                     read_mapped;
  logic    [            1:0]                read_resp;

  // Job, status and results
  job_t                                     job_r;
  job_t                                     job_nxt;
  logic                                     busy;
  logic                                     start;
  logic                                     start_r;
  logic                                     abort;
  logic                                     abort_r;
  logic                                     job_done;
  err_e                                     error_r;
  logic                                     aborted_r;
  result_t                                  result_r;
  err_e                                     error_now;
  logic                                     aborted_now;
  result_t                                  result_now;
  logic    [      IRQ_W-1:0]                irq_status_r;
  logic    [      IRQ_W-1:0]                irq_status_nxt;
  logic    [      IRQ_W-1:0]                irq_status_now;
  logic    [      IRQ_W-1:0]                irq_enable_r;
  logic    [      IRQ_W-1:0]                irq_enable_nxt;
  logic    [      IRQ_W-1:0]                irq_set;
  logic    [      IRQ_W-1:0]                irq_clear;
  logic                                     irq_r;

  // Counters
  logic    [   COUNTERS-1:0][    CNT_W-1:0] cnt_r;
  logic    [   COUNTERS-1:0][CNT_INC_W-1:0] cnt_inc;
  logic    [   COUNTERS-1:0]                cnt_top;
  logic    [   COUNTERS-1:0][  CNT_INC_W:0] cnt_low;
  logic    [   COUNTERS-1:0][CNT_INC_W-1:0] cnt_inc_r;
  logic    [   COUNTERS-1:0][    CNT_W-1:0] cnt_value;

  // Job register at a word address
  function automatic logic job_hit(logic [WORD_ADDR_W-1:0] addr);
    unique case (addr)
      ADDR_MODE, ADDR_COUNT, ADDR_START_INDEX, ADDR_SAMPLES, ADDR_IN_ADDR_LO, ADDR_IN_ADDR_HI,
      ADDR_VOX_ADDR_LO, ADDR_VOX_ADDR_HI, ADDR_SMP_ADDR_LO, ADDR_SMP_ADDR_HI:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Any register at a word address
  function automatic logic reg_hit(logic [WORD_ADDR_W-1:0] addr);
    unique case (addr)
      ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_RES_VOXELS,
      ADDR_RES_SAMPLES, ADDR_RES_FLAGS:
      return 1'b1;
      default: begin
        return job_hit(addr) ||
            ((addr >= ADDR_COUNTERS) && (addr < ADDR_COUNTERS + WORD_ADDR_W'(COUNTERS)));
      end
    endcase
  endfunction

  // Apply the byte strobes to a register's present value
  function automatic logic [WORD_W-1:0] merge(logic [WORD_W-1:0] old_value, logic [WORD_W-1:0] data,
                                              logic [WORD_W-1:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // MODE register as read
  function automatic logic [WORD_W-1:0] mode_read(mode_e mode, logic mean,
                                                  logic [EDGE_W-1:0] edge_exp, logic [7:0] stride);
    logic [WORD_W-1:0] word;
    word = '0;
    word[MODE_MODE_LSB+:2] = mode;
    word[MODE_MEAN] = mean;
    word[MODE_EDGE_LSB+:EDGE_W] = edge_exp;
    word[MODE_STRIDE_LSB+:8] = stride;
    return word;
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
      .o_rd_req        (read_req),
      .o_rd_addr       (read_addr),
      .i_rd_data       (read_data),
      .i_rd_resp       (read_resp)
  );

  always_comb begin
    for (int byte_idx = 0; byte_idx < STRB_W; byte_idx++) begin
      write_mask[BYTE_W*byte_idx+:BYTE_W] = {BYTE_W{write_strb[byte_idx]}};
    end
  end

  // Count the cycle of start_r as busy, because control raises its own busy a cycle later
  assign busy = i_busy || start_r;

  // Decode the write: job registers and START are refused while busy
  assign write_mapped = reg_hit(write_addr);
  assign write_job = job_hit(write_addr);
  assign write_ctrl = (write_addr == ADDR_CTRL) && write_strb[0];
  assign write_start = write_ctrl && write_data[CTRL_START];
  assign write_refused = !write_mapped || ((write_job || write_start) && busy);
  assign write_ok = write_now && !write_refused;

  // A job register write is refused only while busy, so the job enables skip the full address
  // decode of write_ok, which would lie on the port's input path
  assign write_job_ok = write_now && !busy;
  assign write_resp = write_refused ? LITE_SLVERR : LITE_OKAY;

  // START and ABORT of the write. CTRL is always mapped, so they skip the full address decode of
  // write_ok. Both go to control from flops, one cycle after the write.
  assign start = write_now && write_start && !busy;
  assign abort = write_now && write_ctrl && write_data[CTRL_ABORT] && !write_data[CTRL_START] &&
                 busy;

  // Job registers
  assign mode_word = merge(
      mode_read(job_r.mode, job_r.mean, job_r.edge_exp, job_r.stride), write_data, write_mask
  );

  always_comb begin
    job_nxt = job_r;
    if (write_job_ok) begin
      unique case (write_addr)
        ADDR_MODE: begin
          job_nxt.mode     = mode_e'(mode_word[MODE_MODE_LSB+:2]);
          job_nxt.mean     = mode_word[MODE_MEAN];
          job_nxt.edge_exp = mode_word[MODE_EDGE_LSB+:EDGE_W];
          job_nxt.stride   = mode_word[MODE_STRIDE_LSB+:8];
        end
        ADDR_COUNT: job_nxt.count = merge(job_r.count, write_data, write_mask);
        ADDR_START_INDEX: job_nxt.start_index = merge(job_r.start_index, write_data, write_mask);
        ADDR_SAMPLES: job_nxt.samples = merge(job_r.samples, write_data, write_mask);
        ADDR_IN_ADDR_LO: job_nxt.in_addr[31:0] = merge(job_r.in_addr[31:0], write_data, write_mask);
        ADDR_IN_ADDR_HI: begin
          if (write_strb[0]) job_nxt.in_addr[AXI_ADDR_W-1:32] = write_data[ADDR_HI_W-1:0];
        end
        ADDR_VOX_ADDR_LO: begin
          job_nxt.vox_addr[31:0] = merge(job_r.vox_addr[31:0], write_data, write_mask);
        end
        ADDR_VOX_ADDR_HI: begin
          if (write_strb[0]) job_nxt.vox_addr[AXI_ADDR_W-1:32] = write_data[ADDR_HI_W-1:0];
        end
        ADDR_SMP_ADDR_LO: begin
          job_nxt.smp_addr[31:0] = merge(job_r.smp_addr[31:0], write_data, write_mask);
        end
        ADDR_SMP_ADDR_HI: begin
          if (write_strb[0]) job_nxt.smp_addr[AXI_ADDR_W-1:32] = write_data[ADDR_HI_W-1:0];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= '0;
    end else begin
      job_r <= job_nxt;
    end
  end

  // Register the pulses to control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      start_r <= start;
      abort_r <= abort;
    end
  end

  // Outcome of the last job, cleared by START. START clears it and the counters through start_r,
  // which also keeps the register port's write decode off their wide enables. Control reports
  // the end in the cycle in which BUSY has fallen, so a read in that cycle takes the outcome
  // from the inputs.
  assign job_done = i_job_end && (i_job_error == ERR_NONE) && !i_job_aborted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r   <= ERR_NONE;
      aborted_r <= 1'b0;
      result_r  <= '0;
    end else if (i_job_end) begin
      error_r   <= i_job_error;
      aborted_r <= i_job_aborted;
      if (job_done) result_r <= i_result;
    end else if (start_r) begin
      error_r   <= ERR_NONE;
      aborted_r <= 1'b0;
      result_r  <= '0;
    end
  end

  assign error_now          = i_job_end ? i_job_error : error_r;
  assign aborted_now        = i_job_end ? i_job_aborted : aborted_r;
  assign result_now         = job_done ? i_result : result_r;

  // Interrupt status. The outcome's bits count as set at the edge before it arrives, so they go
  // in ahead of a clear in the same cycle, and a clear one cycle earlier does not touch them.
  assign irq_set[IRQ_DONE]  = job_done;
  assign irq_set[IRQ_ERROR] = i_job_end && (i_job_error != ERR_NONE);
  assign irq_status_now     = irq_status_r | irq_set;

  always_comb begin
    irq_clear = '0;
    if (write_now && write_strb[0] && (write_addr == ADDR_IRQ_STATUS)) begin
      irq_clear = write_data[IRQ_W-1:0];
    end
  end

  always_comb begin
    irq_status_nxt = irq_status_now & ~irq_clear;
    irq_enable_nxt = irq_enable_r;
    if (write_now && write_strb[0] && (write_addr == ADDR_IRQ_ENABLE)) begin
      irq_enable_nxt = write_data[IRQ_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_now & irq_enable_r);
    end
  end

  assign o_irq = irq_r && i_rst_n;

  // Counter events, counted only while busy
  always_comb begin
    cnt_inc = '0;
    if (i_busy) begin
      cnt_inc[CNT_CLEAR_WAIT] = CNT_INC_W'(i_phase == PHASE_CLEAR);
      cnt_inc[CNT_READ]       = CNT_INC_W'(i_phase == PHASE_READ);
      cnt_inc[CNT_FINISH]     = CNT_INC_W'(i_phase == PHASE_FINISH);
      cnt_inc[CNT_SAMPLE]     = CNT_INC_W'(i_phase == PHASE_SAMPLE);
      cnt_inc[CNT_FLUSH]      = CNT_INC_W'(i_phase == PHASE_FLUSH);
      cnt_inc[CNT_DRAIN]      = CNT_INC_W'(i_phase == PHASE_DRAIN);
      cnt_inc[CNT_POINTS]     = i_cnt_evt.points;
      cnt_inc[CNT_VOX_STALL]  = CNT_INC_W'(i_cnt_evt.vox_stall);
      cnt_inc[CNT_ACC_STALL]  = CNT_INC_W'(i_cnt_evt.acc_stall);
      cnt_inc[CNT_RD_BEATS]   = CNT_INC_W'(i_cnt_evt.rd_beat);
      cnt_inc[CNT_WR_BEATS]   = CNT_INC_W'(i_cnt_evt.wr_beat);
    end
  end

  // Counters: START zeroes them, and each holds at its largest value. The events are registered
  // first, because they come from the memory handshakes, and a counter reads as its flops plus
  // the registered events, so that a read in the cycle after BUSY falls still sees the last
  // cycle of the job. START zeroes them through start_r, which clears cnt_value in the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_inc_r <= '0;
    end else begin
      cnt_inc_r <= cnt_inc;
    end
  end

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      cnt_top[counter] = &cnt_r[counter][CNT_W-1:CNT_INC_W];
      cnt_low[counter] = {1'b0, cnt_r[counter][CNT_INC_W-1:0]} +
                         (CNT_INC_W + 1)'(cnt_inc_r[counter]);
      if (start_r) begin
        cnt_value[counter] = '0;
      end else if (!cnt_top[counter]) begin
        cnt_value[counter] = cnt_r[counter] + CNT_W'(cnt_inc_r[counter]);
      end else if (cnt_low[counter][CNT_INC_W]) begin
        cnt_value[counter] = '1;
      end else begin
        cnt_value[counter] = {cnt_r[counter][CNT_W-1:CNT_INC_W], cnt_low[counter][CNT_INC_W-1:0]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= cnt_value;
    end
  end

  // Read words, from the values before this cycle's changes. Every register lies in the first
  // 64 words, so the read is one multiplexer on the low address bits.
  always_comb begin
    read_words = '0;
    read_hits  = '0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      read_words[READ_SEL_W'(ADDR_COUNTERS)+READ_SEL_W'(counter)] = cnt_value[counter];
      read_hits[READ_SEL_W'(ADDR_COUNTERS)+READ_SEL_W'(counter)]  = 1'b1;
    end
    read_words[READ_SEL_W'(ADDR_ID)] = BLOCK_ID;
    read_words[READ_SEL_W'(ADDR_STATUS)][STATUS_BUSY] = busy;
    read_words[READ_SEL_W'(ADDR_STATUS)][STATUS_CLEARING] = i_clearing;
    read_words[READ_SEL_W'(ADDR_STATUS)][STATUS_ABORTED] = aborted_now;
    read_words[READ_SEL_W'(ADDR_STATUS)][STATUS_PHASE_LSB+:3] = i_phase;
    read_words[READ_SEL_W'(ADDR_STATUS)][STATUS_ERROR_LSB+:4] = error_now;
    read_words[READ_SEL_W'(ADDR_IRQ_STATUS)] = WORD_W'(irq_status_now);
    read_words[READ_SEL_W'(ADDR_IRQ_ENABLE)] = WORD_W'(irq_enable_r);
    read_words[READ_SEL_W'(ADDR_MODE)] = mode_read(
        job_r.mode, job_r.mean, job_r.edge_exp, job_r.stride
    );
    read_words[READ_SEL_W'(ADDR_COUNT)] = job_r.count;
    read_words[READ_SEL_W'(ADDR_START_INDEX)] = job_r.start_index;
    read_words[READ_SEL_W'(ADDR_SAMPLES)] = job_r.samples;
    read_words[READ_SEL_W'(ADDR_IN_ADDR_LO)] = job_r.in_addr[31:0];
    read_words[READ_SEL_W'(ADDR_IN_ADDR_HI)] = WORD_W'(job_r.in_addr[AXI_ADDR_W-1:32]);
    read_words[READ_SEL_W'(ADDR_VOX_ADDR_LO)] = job_r.vox_addr[31:0];
    read_words[READ_SEL_W'(ADDR_VOX_ADDR_HI)] = WORD_W'(job_r.vox_addr[AXI_ADDR_W-1:32]);
    read_words[READ_SEL_W'(ADDR_SMP_ADDR_LO)] = job_r.smp_addr[31:0];
    read_words[READ_SEL_W'(ADDR_SMP_ADDR_HI)] = WORD_W'(job_r.smp_addr[AXI_ADDR_W-1:32]);
    read_words[READ_SEL_W'(ADDR_RES_VOXELS)] = WORD_W'(result_now.voxels);
    read_words[READ_SEL_W'(ADDR_RES_SAMPLES)] = WORD_W'(result_now.samples);
    read_words[READ_SEL_W'(ADDR_RES_FLAGS)][FLAG_SHORT] = result_now.short_flag;
    read_hits[READ_SEL_W'(ADDR_ID)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_CTRL)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_STATUS)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_IRQ_STATUS)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_IRQ_ENABLE)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_MODE)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_COUNT)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_START_INDEX)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_SAMPLES)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_IN_ADDR_LO)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_IN_ADDR_HI)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_VOX_ADDR_LO)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_VOX_ADDR_HI)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_SMP_ADDR_LO)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_SMP_ADDR_HI)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_RES_VOXELS)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_RES_SAMPLES)] = 1'b1;
    read_hits[READ_SEL_W'(ADDR_RES_FLAGS)] = 1'b1;
  end

  // Select the word
  assign read_low = (read_addr[WORD_ADDR_W-1:READ_SEL_W] == '0);
  assign read_data = read_low ? read_words[read_addr[READ_SEL_W-1:0]] : '0;
  assign read_mapped = read_low && read_hits[read_addr[READ_SEL_W-1:0]];

  assign read_resp = read_mapped ? LITE_OKAY : LITE_SLVERR;

  // Control outputs
  assign o_job = job_r;
  assign o_start = start_r;
  assign o_abort = abort_r;

`ifndef SYNTHESIS
  a_job_static :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy |=> $stable(job_r));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !busy);
  a_start_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start == (write_ok && write_start));
  a_abort_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      abort == (write_ok && write_ctrl && write_data[CTRL_ABORT] && !write_data[CTRL_START] &&
                busy));
  a_start_then_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |=> !read_req);
  a_start_no_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> cnt_inc == '0);
  a_job_write_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_now && write_job |-> write_ok == write_job_ok);
  a_irq_write_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_now && (write_addr == ADDR_IRQ_STATUS || write_addr == ADDR_IRQ_ENABLE) |-> write_ok);
  a_read_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_mapped == reg_hit(read_addr));
  a_abort_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort |-> busy && !start);
  a_start_sets_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |=> busy);
  a_start_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_r |=> i_busy || i_job_end);
  a_end_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_end |-> !i_busy && !start_r && $past(
      busy
  ));
  a_irq_done_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_done |-> irq_status_now[IRQ_DONE]);
  a_irq_done_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_done && !irq_clear[IRQ_DONE] |=> irq_status_r[IRQ_DONE]);
  a_phase_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_busy |-> i_phase == PHASE_IDLE);
`endif

endmodule
