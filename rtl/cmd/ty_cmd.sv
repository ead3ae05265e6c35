// Command processor

module ty_cmd
  import ty_pta_pkg::*;
#(
  parameter bit BIAS_EN   = 1'b1,
  parameter bit RADIUS_EN = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Registers
  input  ring_ctrl_t i_ctrl,
  output ring_stat_t o_stat,

  // Descriptor fetch
  output logic     o_rd_req_valid,
  input  logic     i_rd_req_ready,
  output rd_req_t  o_rd_req,
  input  logic     i_rd_beat_valid,
  // A beat error also raises i_rd_err, and the fetch uses sub-ID 0 alone
  // verilator lint_off UNUSEDSIGNAL
  input  rd_beat_t i_rd_beat,
  // verilator lint_on UNUSEDSIGNAL

  // Status write-back
  output logic     o_wr_req_valid,
  input  logic     i_wr_req_ready,
  output wr_req_t  o_wr_req,
  output logic     o_wr_beat_valid,
  input  logic     i_wr_beat_ready,
  output wr_beat_t o_wr_beat,
  input  logic     i_wr_done,
  input  logic     i_wr_done_err,

  // Job control
  output job_cfg_t                    o_cfg,
  output logic                        o_build_start,
  output logic                        o_attn_start,
  output logic                        o_flush,
  input  logic                        i_build_done,
  input  logic                        i_build_err_valid,
  input  error_e                      i_build_err_code,
  input  logic      [OCCUPANCY_W-1:0] i_build_voxels,
  input  logic      [       PAGE_W:0] i_build_pages,
  input  logic                        i_attn_done,
  input  logic                        i_attn_err_valid,
  input  logic                        i_rd_idle,
  input  logic                        i_wr_idle,
  input  logic                        i_rd_err,
  input  logic                        i_wr_err,
  // Only the attention events feed the status words
  // verilator lint_off UNUSEDSIGNAL
  input  perf_evt_t                   i_evt
  // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned FETCH_WORDS = DW_STATUS;
  localparam int unsigned FETCH_BEATS = FETCH_WORDS * 4 / AXI_BEAT_BYTES;
  localparam int unsigned BEAT_WORDS = AXI_BEAT_BYTES / 4;
  localparam int unsigned DESC_LOG2 = $clog2(DESC_BYTES);
  localparam int unsigned INDEX_W = (1 << RING_LOG2_W) - 1;
  localparam int unsigned BEAT_IDX_W = $clog2(DESC_BEATS);
  localparam int unsigned STATUS_OFFSET = DESC_STATUS_BEAT * AXI_BEAT_BYTES;
  localparam int unsigned STATUS_VALID_BIT = 31;
  // A write response reaches the job counters two cycles after the write master reports idle
  // (registered in ty_axi_wr and again in ty_out), so the status waits that long
  localparam int unsigned EVENT_DEPTH = 2;
  localparam int unsigned SETTLE_W = $clog2(EVENT_DEPTH + 1);

  typedef enum logic [3:0] {
    S_IDLE,
    S_FETCH_REQ,
    S_FETCH_DATA,
    S_CHECK,
    S_HOLD,
    S_RUN,
    S_DRAIN,
    S_FLUSH,
    S_STATUS,
    S_STATUS_WAIT
  } state_e;

  state_e                           state_r;
  state_e                           state_nxt;
  logic     [FETCH_WORDS-1:0][31:0] desc_r;
  logic     [ BEAT_IDX_W-1:0]       beat_idx_r;
  addr_t                            desc_addr_r;
  logic     [           31:0]       head_r;
  addr_t                            ring_base_r;
  logic     [RING_LOG2_W-1:0]       ring_log2_r;
  logic                             busy_r;
  logic                             halted_r;
  logic                             table_valid_r;
  logic     [     EDGE_W-1:0]       table_edge_r;
  logic                             set_done_r;
  logic                             set_error_r;
  error_e                           err_code_r;
  logic     [           31:0]       err_head_r;
  logic                             status_failed_r;
  job_cfg_t                         cfg_r;
  logic                             build_start_r;
  logic                             attn_start_r;
  logic                             flush_r;
  logic                             flush_held_r;
  error_e                           job_err_r;
  logic                             job_started_r;
  logic                             rd_req_valid_r;
  logic                             wr_req_valid_r;
  logic                             wr_beat_valid_r;
  beat_t                            status_r;
  logic     [           31:0]       cycles_r;
  logic     [           31:0]       records_r;
  logic     [           31:0]       capped_r;
  logic     [           31:0]       page_fetch_r;
  logic     [           31:0]       records_next_r;
  logic     [           31:0]       capped_next_r;
  logic     [           31:0]       page_fetch_next_r;
  logic                             counting;
  logic     [   SETTLE_W-1:0]       settle_r;

  logic                             desc_bad;
  logic                             is_build;
  logic                             released;
  logic     [           31:0]       release_gap;
  logic     [    INDEX_W-1:0]       ring_mask;
  addr_t                            fetch_addr;
  logic     [    INDEX_W-1:0]       ring_index;
  logic                             can_fetch;
  logic                             abort_window;
  logic                             job_fault;
  error_e                           job_fault_code;
  logic                             finished;
  logic                             quiet;
  logic                             settled;
  logic                             status_sent;
  logic                             retire;
  beat_t                            status_beat;
  job_cfg_t                         cfg_nxt;

  // Add a late event to the head in two halves, the upper one carried by the lower half's all
  // ones, so that no carry chain from the event spans the whole count and misses the clock
  function automatic logic [31:0] step(logic [31:0] count, logic event_bit);
    logic [15:0] low;
    logic [15:0] high;
    low  = count[15:0] + 16'(event_bit);
    high = count[31:16] + 16'(event_bit && (&count[15:0]));
    return {high, low};
  endfunction

  // Descriptor checks
  ty_cmd_check #(
    .BIAS_EN  (BIAS_EN),
    .RADIUS_EN(RADIUS_EN)
  ) u_check (
    .i_desc(desc_r),
    .o_bad (desc_bad)
  );

  assign is_build = (desc_r[DW_CTRL][DW0_OPCODE_LSB+:4] == OP_BUILD);

  // Fetch address of the head descriptor, from copies of the ring geometry taken a cycle
  // earlier. The geometry cannot change while ENABLE is set, and a fetch needs ENABLE, so the
  // copies are exact when the address is used. The add from the ports would miss the clock.
  always_ff @(posedge i_clk) begin
    ring_base_r <= i_ctrl.ring_base;
    ring_log2_r <= i_ctrl.ring_log2;
  end

  assign ring_mask  = ~(INDEX_W'('1) << ring_log2_r);
  assign ring_index = head_r[INDEX_W-1:0] & ring_mask;
  assign fetch_addr = ring_base_r + (addr_t'(ring_index) << DESC_LOG2);
  assign can_fetch  = i_ctrl.enable && !halted_r && (head_r != i_ctrl.tail);

  // WAIT barrier on free-running counts
  assign release_gap = i_ctrl.release_count - head_r;
  assign released    = !release_gap[31] && (release_gap != '0);

  // Errors of the job; the first one stands
  assign abort_window = (state_r inside {S_FETCH_REQ, S_FETCH_DATA, S_CHECK, S_HOLD, S_RUN});

  always_comb begin
    job_fault      = 1'b0;
    job_fault_code = ERR_NONE;
    if (state_r inside {S_FETCH_REQ, S_FETCH_DATA, S_CHECK, S_HOLD, S_RUN, S_DRAIN}) begin
      if (i_rd_err || i_wr_err) begin
        job_fault      = 1'b1;
        job_fault_code = ERR_BUS;
      end else if (state_r == S_RUN && i_build_err_valid && cfg_r.opcode == OP_BUILD) begin
        job_fault      = 1'b1;
        job_fault_code = i_build_err_code;
      end else if (state_r == S_RUN && i_attn_err_valid && cfg_r.opcode == OP_ATTN) begin
        job_fault      = 1'b1;
        job_fault_code = ERR_DESC;
      end else if (abort_window && i_ctrl.abort) begin
        job_fault      = 1'b1;
        job_fault_code = ERR_ABORTED;
      end else if (state_r == S_CHECK && desc_bad) begin
        job_fault      = 1'b1;
        job_fault_code = ERR_DESC;
      end else if (state_r == S_CHECK && !is_build && !table_valid_r) begin
        job_fault      = 1'b1;
        job_fault_code = ERR_NO_TABLE;
      end
    end
  end

  assign finished = (cfg_r.opcode == OP_BUILD) ? i_build_done : i_attn_done;

  // Job configuration from the descriptor
  always_comb begin
    cfg_nxt.opcode      = opcode_e'(desc_r[DW_CTRL][DW0_OPCODE_LSB+:4]);
    cfg_nxt.irq         = desc_r[DW_CTRL][DW0_IRQ];
    cfg_nxt.bias_on     = !is_build && desc_r[DW_CTRL][DW0_BIAS];
    cfg_nxt.radius_on   = !is_build && desc_r[DW_CTRL][DW0_RADIUS];
    cfg_nxt.k_log2_div8 = desc_r[DW_CTRL][DW0_K_LSB+:2];
    cfg_nxt.c_log2      = desc_r[DW_CTRL][DW0_C_LSB+:3];
    cfg_nxt.h_log2      = desc_r[DW_CTRL][DW0_H_LSB+:2];
    cfg_nxt.count       = desc_r[DW_COUNT][15:0];
    cfg_nxt.edge_exp    = is_build ? desc_r[DW_COUNT][16+:EDGE_W] : table_edge_r;
    cfg_nxt.src_addr    = {desc_r[DW_SRC+1][AXI_ADDR_W-33:0], desc_r[DW_SRC]};
    cfg_nxt.aux_addr    = {desc_r[DW_AUX+1][AXI_ADDR_W-33:0], desc_r[DW_AUX]};
    cfg_nxt.coord_addr  = {desc_r[DW_COORD+1][AXI_ADDR_W-33:0], desc_r[DW_COORD]};
    cfg_nxt.kv_addr     = {desc_r[DW_KV+1][AXI_ADDR_W-33:0], desc_r[DW_KV]};
    cfg_nxt.out_addr    = {desc_r[DW_OUT+1][AXI_ADDR_W-33:0], desc_r[DW_OUT]};
    cfg_nxt.bias_addr   = {desc_r[DW_BIAS+1][AXI_ADDR_W-33:0], desc_r[DW_BIAS]};
    cfg_nxt.pool_pages  = desc_r[DW_POOL_RADIUS][PAGE_W-1:0];
    cfg_nxt.radius_sq   = desc_r[DW_POOL_RADIUS];
    cfg_nxt.out_scale   = desc_r[DW_OUT_SCALE];
    for (int head = 0; head < MAX_H; head++) begin
      cfg_nxt.head_scale[head] = desc_r[DW_HEAD_SCALE+head];
    end
  end

  // Status words
  always_comb begin
    status_beat = '0;
    status_beat[7:0] = job_err_r;
    status_beat[STATUS_VALID_BIT] = 1'b1;
    if (is_build) begin
      status_beat[63:32]  = (job_err_r == ERR_NONE) ? 32'(cfg_r.count) : '0;
      status_beat[95:64]  = job_started_r ? 32'(i_build_voxels) : '0;
      status_beat[127:96] = job_started_r ? 32'(i_build_pages) : '0;
    end else begin
      status_beat[63:32]  = records_r;
      status_beat[95:64]  = capped_r;
      status_beat[127:96] = page_fetch_r;
    end
    status_beat[159:128] = cycles_r;
  end

  // Both masters idle, and every event of their last responses counted
  assign quiet = i_rd_idle && i_wr_idle && (state_r == S_DRAIN || flush_held_r);
  assign settled = quiet && (settle_r == SETTLE_W'(EVENT_DEPTH));

  assign status_sent = (!wr_req_valid_r || i_wr_req_ready) && (!wr_beat_valid_r || i_wr_beat_ready);
  assign retire = (state_r == S_STATUS_WAIT) && i_wr_done;

  // Sequencer
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      S_IDLE: if (can_fetch) state_nxt = S_FETCH_REQ;
      S_FETCH_REQ:
      if (job_fault) state_nxt = S_FLUSH;
      else if (i_rd_req_ready) state_nxt = S_FETCH_DATA;
      S_FETCH_DATA:
      if (job_fault) state_nxt = S_FLUSH;
      else if (i_rd_beat_valid && i_rd_beat.last) state_nxt = S_CHECK;
      S_CHECK:
      if (job_fault) state_nxt = S_FLUSH;
      else if (desc_r[DW_CTRL][DW0_WAIT] && !released) state_nxt = S_HOLD;
      else state_nxt = S_RUN;
      S_HOLD:
      if (job_fault) state_nxt = S_FLUSH;
      else if (released) state_nxt = S_RUN;
      S_RUN:
      if (job_fault) state_nxt = S_FLUSH;
      else if (finished) state_nxt = S_DRAIN;
      S_DRAIN:
      if (job_fault) state_nxt = S_FLUSH;
      else if (settled) state_nxt = S_STATUS;
      S_FLUSH: if (settled) state_nxt = S_STATUS;
      S_STATUS: if (status_sent) state_nxt = S_STATUS_WAIT;
      S_STATUS_WAIT: if (i_wr_done) state_nxt = S_IDLE;
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= S_IDLE;
      head_r          <= '0;
      busy_r          <= 1'b0;
      halted_r        <= 1'b0;
      table_valid_r   <= 1'b0;
      set_done_r      <= 1'b0;
      set_error_r     <= 1'b0;
      err_code_r      <= ERR_NONE;
      err_head_r      <= '0;
      status_failed_r <= 1'b0;
      build_start_r   <= 1'b0;
      attn_start_r    <= 1'b0;
      flush_r         <= 1'b0;
      flush_held_r    <= 1'b0;
      job_err_r       <= ERR_NONE;
      job_started_r   <= 1'b0;
      rd_req_valid_r  <= 1'b0;
      wr_req_valid_r  <= 1'b0;
      wr_beat_valid_r <= 1'b0;
      beat_idx_r      <= '0;
      settle_r        <= '0;
    end else begin
      state_r       <= state_nxt;
      set_done_r    <= 1'b0;
      set_error_r   <= 1'b0;
      build_start_r <= 1'b0;
      attn_start_r  <= 1'b0;

      // Fetch
      if (state_r == S_IDLE && can_fetch) begin
        busy_r         <= 1'b1;
        rd_req_valid_r <= 1'b1;
        job_err_r      <= ERR_NONE;
        job_started_r  <= 1'b0;
        beat_idx_r     <= '0;
      end
      if (state_r == S_FETCH_REQ && (i_rd_req_ready || job_fault)) rd_req_valid_r <= 1'b0;
      if (state_r == S_FETCH_DATA && i_rd_beat_valid) beat_idx_r <= beat_idx_r + 1'b1;

      // Start the job
      if (state_r inside {S_CHECK, S_HOLD} && state_nxt == S_RUN) begin
        job_started_r <= 1'b1;
        if (is_build) begin
          build_start_r <= 1'b1;
          table_valid_r <= 1'b0;
          table_edge_r  <= desc_r[DW_COUNT][16+:EDGE_W];
        end else begin
          attn_start_r <= 1'b1;
        end
      end

      // Stop everything on the first error and drain
      if (state_nxt == S_FLUSH && state_r != S_FLUSH) begin
        job_err_r    <= job_fault_code;
        flush_r      <= 1'b1;
        flush_held_r <= 1'b0;
      end
      if (state_r == S_FLUSH) begin
        flush_held_r <= 1'b1;
        if (state_nxt != S_FLUSH) flush_r <= 1'b0;
      end

      // Count idle cycles before the status
      if (!(state_r inside {S_DRAIN, S_FLUSH}) || !quiet) settle_r <= '0;
      else if (!settled) settle_r <= settle_r + 1'b1;

      // Status write
      if (state_nxt == S_STATUS && state_r != S_STATUS) begin
        wr_req_valid_r  <= 1'b1;
        wr_beat_valid_r <= 1'b1;
      end
      if (o_wr_req_valid && i_wr_req_ready) wr_req_valid_r <= 1'b0;
      if (o_wr_beat_valid && i_wr_beat_ready) wr_beat_valid_r <= 1'b0;

      // Retire and report
      if (retire) begin
        head_r <= step(head_r, 1'b1);
        busy_r <= 1'b0;
        if (job_err_r != ERR_NONE || i_wr_done_err) begin
          set_error_r     <= 1'b1;
          halted_r        <= 1'b1;
          err_code_r      <= i_wr_done_err ? ERR_BUS : job_err_r;
          status_failed_r <= i_wr_done_err;
          err_head_r      <= head_r;
        end else begin
          set_done_r <= cfg_r.irq;
          if (cfg_r.opcode == OP_BUILD) table_valid_r <= 1'b1;
        end
      end else if (halted_r && i_ctrl.resume) begin
        halted_r <= 1'b0;
      end
    end
  end

  // Descriptor, configuration and status payloads
  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE) desc_addr_r <= fetch_addr;
    if (state_r == S_FETCH_DATA && i_rd_beat_valid && 32'(beat_idx_r) < FETCH_BEATS) begin
      for (int word = 0; word < BEAT_WORDS; word++) begin
        desc_r[32'(beat_idx_r)*BEAT_WORDS+word] <= i_rd_beat.data[32*word+:32];
      end
    end
    if (state_r inside {S_CHECK, S_HOLD} && state_nxt == S_RUN) cfg_r <= cfg_nxt;
    if (state_nxt == S_STATUS && state_r != S_STATUS) status_r <= status_beat;
  end

  // Job counters for the status words. Each event counter keeps its next value in a register,
  // so that the event from the port only selects it.
  assign counting = !(state_r inside {S_IDLE, S_STATUS, S_STATUS_WAIT});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == S_IDLE) begin
      cycles_r          <= '0;
      records_r         <= '0;
      capped_r          <= '0;
      page_fetch_r      <= '0;
      records_next_r    <= 32'd1;
      capped_next_r     <= 32'd1;
      page_fetch_next_r <= 32'd1;
    end else if (counting) begin
      cycles_r <= cycles_r + 1'b1;
      if (i_evt.query_done) begin
        records_r      <= records_next_r;
        records_next_r <= records_next_r + 1'b1;
      end
      if (i_evt.capped) begin
        capped_r      <= capped_next_r;
        capped_next_r <= capped_next_r + 1'b1;
      end
      if (i_evt.page_fetch) begin
        page_fetch_r      <= page_fetch_next_r;
        page_fetch_next_r <= page_fetch_next_r + 1'b1;
      end
    end
  end

  // Outputs
  assign o_rd_req_valid  = rd_req_valid_r;
  assign o_rd_req.addr   = desc_addr_r;
  assign o_rd_req.len    = AXI_LEN_W'(DESC_BEATS - 1);
  assign o_rd_req.sub_id = '0;

  assign o_wr_req_valid  = wr_req_valid_r;
  assign o_wr_req.addr   = desc_addr_r + addr_t'(STATUS_OFFSET);
  assign o_wr_req.len    = '0;
  assign o_wr_beat_valid = wr_beat_valid_r;
  assign o_wr_beat.data  = status_r;
  assign o_wr_beat.strb  = '1;
  assign o_wr_beat.last  = 1'b1;

  assign o_cfg           = cfg_r;
  assign o_build_start   = build_start_r;
  assign o_attn_start    = attn_start_r;
  assign o_flush         = flush_r;

  always_comb begin
    o_stat.head          = head_r;
    o_stat.busy          = busy_r;
    o_stat.halted        = halted_r;
    o_stat.table_valid   = table_valid_r;
    o_stat.set_done      = set_done_r;
    o_stat.set_error     = set_error_r;
    o_stat.err_code      = err_code_r;
    o_stat.err_head      = err_head_r;
    o_stat.status_failed = status_failed_r;
  end

`ifndef SYNTHESIS
  a_rd_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_flush)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
    o_rd_req
  ));
  a_wr_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
    o_wr_req
  ));
  a_wr_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_beat_valid && !i_wr_beat_ready |=> o_wr_beat_valid && $stable(
    o_wr_beat
  ));
  a_flush_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_flush) |=> o_flush);
  a_flush_until_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
    o_flush
  ) |-> $past(
    i_rd_idle
  ) && $past(
    i_wr_idle
  ));
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_build_start && o_attn_start));
  a_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r inside {S_RUN, S_DRAIN} && $past(
    state_r
  ) inside {S_RUN, S_DRAIN} |-> $stable(
    o_cfg
  ));
  a_no_status_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_req_valid |-> !o_flush);
  a_status_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid |-> o_wr_req.addr[4:0] == '0);
  a_next_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    records_next_r == records_r + 1'b1 && capped_next_r == capped_r + 1'b1 &&
      page_fetch_next_r == page_fetch_r + 1'b1);
  a_no_event_after_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {S_STATUS, S_STATUS_WAIT} || state_nxt == S_STATUS) |->
      !(i_evt.query_done || i_evt.capped || i_evt.page_fetch));
`endif

endmodule
