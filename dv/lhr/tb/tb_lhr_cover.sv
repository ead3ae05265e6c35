// Tychy-LHR cover points

// verilator coverage_off
module tb_lhr_cover
  import ty_lhr_pkg::*;
  import ty_lhr_peak_pkg::*;
#(
  parameter int unsigned BUF_W = $clog2(BUFFERS)
) (
  input logic                    i_clk,
  input logic                    i_rst_n,

  // Register port
  input logic                    i_s_axil_awvalid,
  input logic                    o_s_axil_awready,
  input logic [LITE_ADDR_W-1:0]  i_s_axil_awaddr,
  input logic                    i_s_axil_arvalid,
  input logic                    o_s_axil_arready,
  input logic [LITE_ADDR_W-1:0]  i_s_axil_araddr,
  input logic                    o_s_axil_bvalid,
  input logic                    i_s_axil_bready,
  input logic [1:0]              o_s_axil_bresp,
  input logic                    o_s_axil_rvalid,
  input logic                    i_s_axil_rready,
  input logic [LITE_DATA_W-1:0]  o_s_axil_rdata,
  input logic [1:0]              o_s_axil_rresp,

  // Memory master
  input logic                    o_m_axi_awvalid,
  input logic                    i_m_axi_awready,
  input logic [AXI_ADDR_W-1:0]   o_m_axi_awaddr,
  input logic [AXI_LEN_W-1:0]    o_m_axi_awlen,
  input logic                    o_m_axi_wvalid,
  input logic                    i_m_axi_wready,
  input logic [AXI_DATA_W-1:0]   o_m_axi_wdata,
  input logic                    o_m_axi_wlast,

  // Registers
  input cfg_t                    cfg,
  input logic                    enable,
  input logic                    start,
  input logic                    stop,
  input logic [RING_INDEX_W-1:0] rd_index,

  // Ingest and its buffers
  input logic                    accum_start,
  input logic [BUF_W-1:0]        accum_buf,
  input logic                    pass_start,
  input logic [BUF_W-1:0]        pass_buf,
  input logic                    pass_abort,
  input logic                    pass_done,
  input cnt_evt_t                ingest_cnt,

  // Peak candidates of every lane, as the strongest-returns stage takes them
  input logic [LANES-1:0]                          keep_valid,
  input logic [LANES-1:0]                          keep_advance,
  input cand_t [LANES-1:0]                         keep_cand,
  input logic [LANES-1:0][LANE_CHANNELS-1:0][THR_W-1:0] keep_thr
);

  localparam int unsigned RECORD_BEATS = 2;
  localparam int unsigned RD_DELAY = 4;
  localparam logic [LITE_ADDR_W-1:0] CONFIG_FIRST = REG_CHAN_ENABLE;
  localparam logic [LITE_ADDR_W-1:0] CONFIG_LOW_LAST = REG_OUT_SHIFT;
  localparam logic [LITE_ADDR_W-1:0] CONFIG_HIGH_FIRST = REG_RING_BASE_LO;
  localparam logic [LITE_ADDR_W-1:0] CONFIG_LAST = REG_RING_SIZE;
  localparam logic [LITE_ADDR_W-1:0] TABLE_FIRST = REG_CHAN_TABLE;
  localparam logic [LITE_ADDR_W-1:0] TABLE_LAST = 12'h1FC;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned DROP_MAX = (1 << DROP_W) - 1;

  default clocking @(posedge i_clk); endclocking
  default disable iff (!i_rst_n);

  // Register writes and reads, one at a time
  logic [LITE_ADDR_W-1:0] write_addr;
  logic [LITE_ADDR_W-1:0] read_addr;
  logic                   write_slverr;
  logic                   read_slverr;
  logic                   unmapped;
  logic                   in_config;
  logic                   in_table;

  always_ff @(posedge i_clk) begin
    if (i_s_axil_awvalid && o_s_axil_awready) write_addr <= {i_s_axil_awaddr[11:2], 2'b00};
    if (i_s_axil_arvalid && o_s_axil_arready) read_addr <= {i_s_axil_araddr[11:2], 2'b00};
  end

  assign write_slverr = o_s_axil_bvalid && i_s_axil_bready && o_s_axil_bresp == RESP_SLVERR;
  assign read_slverr = o_s_axil_rvalid && i_s_axil_rready && o_s_axil_rresp == RESP_SLVERR;
  assign in_config = (write_addr >= CONFIG_FIRST && write_addr <= CONFIG_LOW_LAST)
                     || (write_addr >= CONFIG_HIGH_FIRST && write_addr <= CONFIG_LAST);
  assign in_table = write_addr >= TABLE_FIRST && write_addr <= TABLE_LAST;
  assign unmapped = !(in_config || in_table || write_addr <= REG_ERR_INDEX
                      || write_addr == REG_RING_WR || write_addr == REG_RING_RD
                      || (write_addr >= REG_COUNTERS && write_addr < REG_COUNTERS + 4 * COUNTERS));

  // Open column, process pass and burst, as seen at ingest and at the memory port
  logic                   column_open;
  logic                   column_events;
  logic                   pass_open;
  logic [BUF_W-1:0]       accum_buf_r;
  logic [BUF_W-1:0]       pass_buf_r;
  int unsigned            drops_in_row;
  logic                   burst_open;
  logic                   beat_high;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      column_open <= 1'b0;
      column_events <= 1'b0;
      pass_open <= 1'b0;
      drops_in_row <= 0;
      burst_open <= 1'b0;
      beat_high <= 1'b0;
    end else begin
      if (accum_start) begin
        column_open <= 1'b1;
        column_events <= 1'b0;
        accum_buf_r <= accum_buf;
      end else if (ingest_cnt.column || ingest_cnt.dropped || start || stop) begin
        column_open <= 1'b0;
      end
      if (ingest_cnt.evt_taken != 0) column_events <= 1'b1;

      if (pass_start) begin
        pass_open <= 1'b1;
        pass_buf_r <= pass_buf;
      end else if (pass_done || pass_abort || start) begin
        pass_open <= 1'b0;
      end

      if (accum_start || start) drops_in_row <= 0;
      else if (ingest_cnt.dropped) drops_in_row <= drops_in_row + 1;

      if (o_m_axi_wvalid && i_m_axi_wready) begin
        burst_open <= !o_m_axi_wlast;
        beat_high <= !beat_high;
      end
    end
  end

  // Buffer changes, each buffer on its own
  wire accum_0 = accum_start && accum_buf == BUF_W'(0);
  wire accum_1 = accum_start && accum_buf == BUF_W'(1);
  wire full_0 = ingest_cnt.column && column_open && accum_buf_r == BUF_W'(0);
  wire full_1 = ingest_cnt.column && column_open && accum_buf_r == BUF_W'(1);
  wire proc_0 = pass_start && pass_buf == BUF_W'(0);
  wire proc_1 = pass_start && pass_buf == BUF_W'(1);
  wire free_0 = pass_done && pass_open && pass_buf_r == BUF_W'(0);
  wire free_1 = pass_done && pass_open && pass_buf_r == BUF_W'(1);

  c_free_to_accum_0 : cover property (accum_0);
  c_free_to_accum_1 : cover property (accum_1);
  c_accum_to_full_0 : cover property (full_0);
  c_accum_to_full_1 : cover property (full_1);
  c_full_to_proc_0 : cover property (proc_0);
  c_full_to_proc_1 : cover property (proc_1);
  c_proc_to_free_0 : cover property (free_0);
  c_proc_to_free_1 : cover property (free_1);

  // Drops
  c_column_dropped : cover property (ingest_cnt.dropped);
  c_drop_run : cover property (ingest_cnt.dropped && drops_in_row >= 1);

  // Records on the memory port
  wire         record_high = o_m_axi_wvalid && i_m_axi_wready && beat_high;
  wire         point_high = record_high && o_m_axi_wdata[63:62] == REC_POINT;
  wire         column_high = record_high && o_m_axi_wdata[63:62] == REC_COLUMN;

  c_drop_count_saturated : cover property (
    column_high && o_m_axi_wdata[31:16] == DROP_W'(DROP_MAX));
  c_saturated_point : cover property (point_high && o_m_axi_wdata[PT_SAT_BIT]);
  c_saturated_column : cover property (column_high && o_m_axi_wdata[15:0] != '0);
  c_peak_bin_first : cover property (
    point_high && o_m_axi_wdata[PT_BIN_LSB +: BIN_W] == BIN_W'(0));
  c_peak_bin_last : cover property (
    point_high && o_m_axi_wdata[PT_BIN_LSB +: BIN_W] == BIN_W'(BINS - 1));

  // More peaks in a channel than NUM_RETURNS keeps. The peak rule is applied here to the
  // candidates, and a candidate held over several cycles is counted once.
  logic [LANES-1:0][RETURNS_W+3:0] peaks;
  logic [LANES-1:0]                channel_more;
  logic [LANES-1:0][LANE_CH_W+BIN_W:0] last_place;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peaks <= '0;
      channel_more <= '0;
      last_place <= '1;
    end else begin
      channel_more <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        cand_t candidate;
        logic  is_peak;
        logic [RETURNS_W+3:0] count;
        candidate = keep_cand[lane];
        if (keep_valid[lane] && keep_advance[lane]
            && last_place[lane] != {1'b0, candidate.channel, candidate.bin}) begin
          last_place[lane] <= {1'b0, candidate.channel, candidate.bin};
          is_peak = candidate.f_prev < candidate.f_peak && candidate.f_peak >= candidate.f_next
                    && THR_W'(candidate.f_peak) > keep_thr[lane][candidate.channel];
          count = candidate.bin == '0 ? '0 : peaks[lane];
          if (is_peak && count != '1) count = count + 1'b1;
          peaks[lane] <= count;
          if (candidate.bin == BIN_W'(BINS - 1)) begin
            channel_more[lane] <= count > (RETURNS_W + 4)'(cfg.num_returns);
          end
        end
      end
    end
  end

  wire more_peaks = channel_more != '0;

  c_more_peaks_than_1 : cover property (more_peaks && cfg.num_returns == NUM_RETURNS_W'(1));
  c_more_peaks_than_2 : cover property (more_peaks && cfg.num_returns == NUM_RETURNS_W'(2));
  c_more_peaks_than_3 : cover property (more_peaks && cfg.num_returns == NUM_RETURNS_W'(3));
  c_more_peaks_than_4 : cover property (more_peaks && cfg.num_returns == NUM_RETURNS_W'(4));

  // Ring wrap and the 4 KiB cut. A burst of fewer than eight records without a column
  // record was cut by the room or a 4 KiB boundary, and the room is judged with RING_RD
  // a few cycles old, which never exceeds what the writer sees.
  logic [AXI_ADDR_W-1:0]   ring_bytes;
  logic [AXI_ADDR_W-1:0]   ring_end;
  logic [AXI_ADDR_W-1:0]   burst_end;
  logic [RING_INDEX_W-1:0] issued;
  logic [RING_INDEX_W-1:0] rd_old [RD_DELAY];
  logic [RING_INDEX_W-1:0] room;
  logic [4:0]              burst_records;
  logic                    wrapped;

  // What each burst was issued with, until its last beat
  typedef struct {
    bit short_burst;
    bit at_page;
    bit at_end;
    bit column;
  } burst_t;

  burst_t                  bursts[$];
  logic                    burst_cut;
  logic                    cut_at_page;
  logic                    cut_at_end;

  assign ring_bytes = AXI_ADDR_W'(RECORD_BYTES) << cfg.ring_size;
  assign ring_end = {cfg.ring_base, PAGE_SHIFT'(0)} + ring_bytes;
  assign burst_end = o_m_axi_awaddr + AXI_ADDR_W'((o_m_axi_awlen + 1) * (AXI_DATA_W / 8));
  assign burst_records = 5'((o_m_axi_awlen + 1) / RECORD_BEATS);
  assign room = (RING_INDEX_W'(1) << cfg.ring_size) - (issued - rd_old[RD_DELAY-1]);

  always @(posedge i_clk) begin
    burst_cut <= 1'b0;
    if (!i_rst_n || start) begin
      issued <= '0;
      wrapped <= 1'b0;
      for (int k = 0; k < RD_DELAY; k++) rd_old[k] <= '0;
      if (!i_rst_n) bursts.delete();
    end else begin
      rd_old[0] <= rd_index;
      for (int k = 1; k < RD_DELAY; k++) rd_old[k] <= rd_old[k-1];

      // Note each burst at its address, and judge it at its last beat
      if (o_m_axi_awvalid && i_m_axi_awready) begin
        burst_t burst;
        burst.short_burst = burst_records < 5'(BURST_RECORDS)
                            && room > RING_INDEX_W'(burst_records);
        burst.at_page = burst_end[PAGE_SHIFT-1:0] == '0 && burst_end != ring_end;
        burst.at_end = burst_end == ring_end;
        burst.column = 1'b0;
        bursts.push_back(burst);
        issued <= issued + RING_INDEX_W'(burst_records);
        wrapped <= burst_end == ring_end;
      end
      if (bursts.size() != 0 && column_high) bursts[0].column = 1'b1;
      if (bursts.size() != 0 && o_m_axi_wvalid && i_m_axi_wready && o_m_axi_wlast) begin
        burst_t burst;
        burst = bursts.pop_front();
        burst_cut <= burst.short_burst && !burst.column;
        cut_at_page <= burst.at_page;
        cut_at_end <= burst.at_end;
      end
    end
  end

  c_cut_at_page : cover property (burst_cut && cut_at_page);
  c_cut_at_ring_end : cover property (burst_cut && cut_at_end);
  c_ring_wrap : cover property (
    o_m_axi_awvalid && i_m_axi_awready && wrapped
    && o_m_axi_awaddr == {cfg.ring_base, PAGE_SHIFT'(0)});

  // Bus errors, as STATUS reports them
  wire status_read = o_s_axil_rvalid && i_s_axil_rready && o_s_axil_rresp == RESP_OKAY
                     && read_addr == REG_STATUS && o_s_axil_rdata[2];

  c_error_exokay : cover property (status_read && o_s_axil_rdata[5:4] == RESP_EXOKAY);
  c_error_slverr : cover property (status_read && o_s_axil_rdata[5:4] == RESP_SLVERR);
  c_error_decerr : cover property (status_read && o_s_axil_rdata[5:4] == RESP_DECERR);

  // SLVERR of the register port. Nothing changes on SLVERR, so ENABLE still holds the
  // value it had when the write was taken.
  c_slverr_config_locked : cover property (write_slverr && in_config && enable);
  c_slverr_table_locked : cover property (write_slverr && in_table && enable);
  c_slverr_num_returns : cover property (write_slverr && write_addr == REG_NUM_RETURNS && !enable);
  c_slverr_ring_size : cover property (write_slverr && write_addr == REG_RING_SIZE && !enable);
  c_slverr_enable_busy : cover property (write_slverr && write_addr == REG_CTRL && !enable);
  c_slverr_unmapped_write : cover property (write_slverr && unmapped);
  c_slverr_unmapped_read : cover property (read_slverr);

  // Stops
  c_stop_in_column : cover property (stop && column_open && column_events);
  c_stop_in_pass : cover property (stop && pass_open);
  c_stop_in_burst : cover property (stop && burst_open);

  // Resets, judged by the state of the cycle before the reset is sampled. The reset that
  // starts the simulation is left out, because the state before it is random.
  logic armed = 1'b0;
  logic ran = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) armed <= 1'b1;
    if (armed && i_rst_n) ran <= 1'b1;
  end

  c_reset_in_column : cover property (@(posedge i_clk) disable iff (1'b0)
    ran && $fell(i_rst_n) && column_open && column_events);
  c_reset_in_pass : cover property (@(posedge i_clk) disable iff (1'b0)
    ran && $fell(i_rst_n) && pass_open);
  c_reset_in_burst : cover property (@(posedge i_clk) disable iff (1'b0)
    ran && $fell(i_rst_n) && burst_open);

endmodule

bind ty_lhr_top tb_lhr_cover u_cover (
  .*,
  .cfg         (u_regs.o_cfg),
  .enable      (u_regs.o_enable),
  .start       (u_regs.o_start),
  .stop        (u_regs.o_stop),
  .rd_index    (u_regs.o_rd_index),
  .accum_start (u_ingest.o_accum_start),
  .accum_buf   (u_ingest.o_accum_buf),
  .pass_start  (u_ingest.o_pass_start),
  .pass_buf    (u_ingest.o_pass_buf),
  .pass_abort  (u_ingest.o_pass_abort),
  .pass_done   (u_ingest.i_pass_done),
  .ingest_cnt  (u_ingest.o_cnt),
  .keep_valid  ({g_peak[3].u_peak.u_keep.i_valid, g_peak[2].u_peak.u_keep.i_valid,
                 g_peak[1].u_peak.u_keep.i_valid, g_peak[0].u_peak.u_keep.i_valid}),
  .keep_advance({g_peak[3].u_peak.u_keep.i_advance, g_peak[2].u_peak.u_keep.i_advance,
                 g_peak[1].u_peak.u_keep.i_advance, g_peak[0].u_peak.u_keep.i_advance}),
  .keep_cand   ({g_peak[3].u_peak.u_keep.i_cand, g_peak[2].u_peak.u_keep.i_cand,
                 g_peak[1].u_peak.u_keep.i_cand, g_peak[0].u_peak.u_keep.i_cand}),
  .keep_thr    ({g_peak[3].u_peak.u_keep.i_thr, g_peak[2].u_peak.u_keep.i_thr,
                 g_peak[1].u_peak.u_keep.i_thr, g_peak[0].u_peak.u_keep.i_thr})
);
