// Tychy-FPS cover points

// verilator coverage_off
module tb_fps_cover
  import ty_fps_pkg::*;
(
  input logic                   i_clk,
  input logic                   i_rst_n,

  // Register port
  input logic                   i_s_axil_awvalid,
  input logic                   o_s_axil_awready,
  input logic [LITE_ADDR_W-1:0] i_s_axil_awaddr,
  input logic                   i_s_axil_wvalid,
  input logic                   o_s_axil_wready,
  input logic [LITE_DATA_W-1:0] i_s_axil_wdata,
  input logic                   o_s_axil_bvalid,
  input logic                   i_s_axil_bready,
  input logic [1:0]             o_s_axil_bresp,
  input logic                   o_s_axil_rvalid,
  input logic                   i_s_axil_rready,
  input logic [1:0]             o_s_axil_rresp,
  input logic                   o_irq,

  // Memory master
  input logic                   o_m_axi_arvalid,
  input logic                   i_m_axi_arready,
  input logic [AXI_LEN_W-1:0]   o_m_axi_arlen,
  input logic                   i_m_axi_rvalid,
  input logic                   o_m_axi_rready,
  input logic [1:0]             i_m_axi_rresp,
  input logic                   i_m_axi_rlast,
  input logic                   o_m_axi_awvalid,
  input logic                   i_m_axi_awready,
  input logic [AXI_ADDR_W-1:0]  o_m_axi_awaddr,
  input logic [AXI_LEN_W-1:0]   o_m_axi_awlen,
  input logic                   o_m_axi_wvalid,
  input logic                   i_m_axi_wready,
  input logic                   o_m_axi_wlast,
  input logic                   i_m_axi_bvalid,
  input logic                   o_m_axi_bready,
  input logic [1:0]             i_m_axi_bresp,

  // Job control
  input job_t                   job,
  input logic                   abort,
  input logic                   busy,
  input phase_e                 phase,
  input logic                   job_end,
  input err_e                   job_error,
  input logic                   job_aborted,
  input result_t                result,
  input logic                   rd_error,
  input logic                   wr_error,

  // Voxel pass, accumulation and sampling
  input logic                   vox_full,
  input logic [SLOT_W:0]        voxels,
  input logic                   clearing,
  input cnt_evt_t               cnt_evt,
  input logic                   smp_start,
  input logic [SLOT_W:0]        smp_entries,
  input logic [SLOT_W:0]        smp_count
);

  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [AXI_LEN_W-1:0] LONGEST = AXI_LEN_W'(AXI_MAX_BEATS - 1);
  localparam int unsigned GROUP = 2 * LANES;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;

  default clocking @(posedge i_clk); endclocking
  default disable iff (!i_rst_n);

  // Jobs that end as done, by mode, representative and stride
  wire done = job_end && job_error == ERR_NONE && !job_aborted;
  wire voxel_job = job.mode == MODE_VOXEL || job.mode == MODE_VOXEL_SAMPLE;

  c_done_voxel_first : cover property (done && job.mode == MODE_VOXEL && !job.mean);
  c_done_voxel_mean : cover property (done && job.mode == MODE_VOXEL && job.mean);
  c_done_sample : cover property (done && job.mode == MODE_SAMPLE);
  c_done_voxel_sample_first : cover property (done && job.mode == MODE_VOXEL_SAMPLE && !job.mean);
  c_done_voxel_sample_mean : cover property (done && job.mode == MODE_VOXEL_SAMPLE && job.mean);
  c_done_voxel_stride_8 : cover property (done && voxel_job && job.stride == 8'd8);
  c_done_voxel_stride_16 : cover property (done && voxel_job && job.stride == 8'd16);
  c_done_sample_stride_8 : cover property (done && !voxel_job && job.stride == 8'd8);
  c_done_sample_stride_16 : cover property (done && !voxel_job && job.stride == 8'd16);
  c_done_edge_0 : cover property (done && voxel_job && job.edge_exp == '0);
  c_done_edge_15 : cover property (done && voxel_job && job.edge_exp == '1);
  c_done_short : cover property (done && result.short_flag);
  c_done_one_point : cover property (done && job.count == 32'd1);

  // Error codes, and VOXEL_FULL by the voxel count and by the table's room
  c_error_bad_job : cover property (job_end && job_error == ERR_BAD_JOB);
  c_error_voxel_full : cover property (job_end && job_error == ERR_VOXEL_FULL);
  c_error_read : cover property (job_end && job_error == ERR_READ);
  c_error_write : cover property (job_end && job_error == ERR_WRITE);
  c_error_after_abort : cover property (job_end && job_aborted && job_error != ERR_NONE);
  c_full_by_count : cover property (vox_full && voxels == (SLOT_W + 1)'(MAX_ENTRIES));
  c_full_by_overflow : cover property (vox_full && voxels < (SLOT_W + 1)'(MAX_ENTRIES));

  // Bus errors in each phase that moves data
  wire voxel_pass = phase == PHASE_READ && voxel_job;
  wire load = phase == PHASE_READ && !voxel_job;

  c_read_error_voxel_pass : cover property (rd_error && voxel_pass);
  c_read_error_load : cover property (rd_error && load);
  c_write_error_finish : cover property (wr_error && phase == PHASE_FINISH);
  c_write_error_sample : cover property (wr_error && phase == PHASE_SAMPLE);
  c_write_error_flush : cover property (wr_error && phase == PHASE_FLUSH);

  // Response codes other than OKAY
  wire read_response = i_m_axi_rvalid && o_m_axi_rready;
  wire write_response = i_m_axi_bvalid && o_m_axi_bready;

  c_rresp_slverr : cover property (read_response && i_m_axi_rresp == RESP_SLVERR);
  c_rresp_decerr : cover property (read_response && i_m_axi_rresp == RESP_DECERR);
  c_rresp_exokay : cover property (read_response && i_m_axi_rresp == RESP_EXOKAY);
  c_bresp_slverr : cover property (write_response && i_m_axi_bresp == RESP_SLVERR);
  c_bresp_decerr : cover property (write_response && i_m_axi_bresp == RESP_DECERR);
  c_bresp_exokay : cover property (write_response && i_m_axi_bresp == RESP_EXOKAY);

  // ABORT in each phase, and where it does nothing
  c_abort_clear : cover property (abort && phase == PHASE_CLEAR);
  c_abort_voxel_pass : cover property (abort && voxel_pass);
  c_abort_load : cover property (abort && load);
  c_abort_finish : cover property (abort && phase == PHASE_FINISH);
  c_abort_sample : cover property (abort && phase == PHASE_SAMPLE);
  c_abort_flush : cover property (abort && phase == PHASE_FLUSH);
  c_abort_drain : cover property (abort && phase == PHASE_DRAIN);
  c_aborted : cover property (job_end && job_aborted);

  // Register writes: START or job registers refused while busy, ABORT while idle
  logic [LITE_ADDR_W-1:0] write_addr;
  logic [LITE_DATA_W-1:0] write_data;
  logic                   write_busy;

  always_ff @(posedge i_clk) begin
    if (i_s_axil_awvalid && o_s_axil_awready) write_addr <= {i_s_axil_awaddr[11:2], 2'b00};
    if (i_s_axil_wvalid && o_s_axil_wready) begin
      write_data <= i_s_axil_wdata;
      write_busy <= busy;
    end
  end

  wire write_answer = o_s_axil_bvalid && i_s_axil_bready;
  wire ctrl_write = write_answer && write_addr == REG_CTRL;
  wire job_write = write_answer && write_addr >= REG_MODE && write_addr <= REG_SMP_ADDR_HI;

  c_start_refused : cover property (
    ctrl_write && write_data[CTRL_START] && !write_data[CTRL_ABORT] && o_s_axil_bresp == RESP_SLVERR);
  c_start_abort_refused : cover property (
    ctrl_write && write_data[CTRL_START] && write_data[CTRL_ABORT] && o_s_axil_bresp == RESP_SLVERR);
  c_abort_idle : cover property (
    ctrl_write && write_data[CTRL_ABORT] && !write_data[CTRL_START] && !write_busy);
  c_job_write_refused : cover property (job_write && o_s_axil_bresp == RESP_SLVERR);
  c_read_unmapped : cover property (o_s_axil_rvalid && i_s_axil_rready && o_s_axil_rresp == RESP_SLVERR);
  c_interrupt : cover property ($rose(o_irq));

  // Table clear: a voxel job waiting for it, and a sampling job running beside it
  c_wait_in_clear : cover property (phase == PHASE_CLEAR);
  c_load_while_clearing : cover property (load && clearing);

  // Sampling sizes: C not a multiple of 64, a last row with no upper half, one entry, the
  // whole store, and M = C
  wire [GROUP_W-1:0] group_rest = smp_entries[GROUP_W-1:0];

  c_sample_partial_row : cover property (smp_start && group_rest > GROUP_W'(LANES));
  c_sample_lower_half_only : cover property (
    smp_start && group_rest != '0 && group_rest <= GROUP_W'(LANES));
  c_sample_one_entry : cover property (smp_start && smp_entries == (SLOT_W + 1)'(1));
  c_sample_whole_store : cover property (smp_start && smp_entries == (SLOT_W + 1)'(MAX_ENTRIES));
  c_sample_all_entries : cover property (
    smp_start && smp_count == smp_entries && smp_entries > (SLOT_W + 1)'(1));

  // Stalls of the voxel pass
  c_vox_stall : cover property (cnt_evt.vox_stall);
  c_acc_stall : cover property (cnt_evt.acc_stall);

  // Write backpressure in each phase that writes
  wire write_stalled = o_m_axi_wvalid && !i_m_axi_wready;

  c_write_stall_finish : cover property (write_stalled && phase == PHASE_FINISH);
  c_write_stall_sample : cover property (write_stalled && phase == PHASE_SAMPLE);
  c_write_stall_flush : cover property (write_stalled && phase == PHASE_FLUSH);
  c_write_address_stall : cover property (o_m_axi_awvalid && !i_m_axi_awready);
  c_read_address_stall : cover property (o_m_axi_arvalid && !i_m_axi_arready);

  // Bursts: the longest, a write burst ending on a 4 KiB boundary, and every slot in use
  logic [PAGE_W-1:0]     burst_end;
  int unsigned           reads_open;
  int unsigned           writes_open;
  logic                  w_burst_open;

  assign burst_end = o_m_axi_awaddr[PAGE_W-1:0] + PAGE_W'((32'(o_m_axi_awlen) + 1) * BEAT_BYTES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open <= 0;
      writes_open <= 0;
      w_burst_open <= 1'b0;
    end else begin
      reads_open <= reads_open + int'(o_m_axi_arvalid && i_m_axi_arready)
                    - int'(read_response && i_m_axi_rlast);
      writes_open <= writes_open + int'(o_m_axi_awvalid && i_m_axi_awready) - int'(write_response);
      if (o_m_axi_wvalid && i_m_axi_wready) w_burst_open <= !o_m_axi_wlast;
    end
  end

  c_read_burst_longest : cover property (o_m_axi_arvalid && i_m_axi_arready && o_m_axi_arlen == LONGEST);
  c_write_burst_longest : cover property (
    o_m_axi_awvalid && i_m_axi_awready && o_m_axi_awlen == LONGEST);
  c_write_burst_short_at_page : cover property (
    o_m_axi_awvalid && i_m_axi_awready && o_m_axi_awlen != LONGEST && burst_end == '0);
  c_reads_all_open : cover property (reads_open == AXI_OUTSTANDING);
  c_writes_all_open : cover property (writes_open == AXI_OUTSTANDING);

  // Resets, judged by the state of the cycle before the reset is sampled. The reset that
  // starts the simulation is left out, because the state before it is random.
  logic   armed = 1'b0;
  logic   ran = 1'b0;
  logic   busy_seen;
  phase_e phase_seen;
  logic   voxel_seen;
  logic   burst_seen;

  always @(posedge i_clk) begin
    if (!i_rst_n) armed <= 1'b1;
    if (armed && i_rst_n) ran <= 1'b1;
  end

  always @(negedge i_clk) begin
    busy_seen <= busy;
    phase_seen <= phase;
    voxel_seen <= voxel_job;
    burst_seen <= w_burst_open || (o_m_axi_wvalid && !i_m_axi_wready);
  end

  c_reset_idle : cover property (@(posedge i_clk) disable iff (1'b0)
    ran && $fell(i_rst_n) && !busy_seen);
  c_reset_voxel_pass : cover property (@(posedge i_clk) disable iff (1'b0)
    ran && $fell(i_rst_n) && phase_seen == PHASE_READ && voxel_seen);
  c_reset_load : cover property (@(posedge i_clk) disable iff (1'b0)
    ran && $fell(i_rst_n) && phase_seen == PHASE_READ && !voxel_seen);
  c_reset_sample : cover property (@(posedge i_clk) disable iff (1'b0)
    ran && $fell(i_rst_n) && phase_seen == PHASE_SAMPLE);
  c_reset_burst : cover property (@(posedge i_clk) disable iff (1'b0)
    ran && $fell(i_rst_n) && burst_seen);

endmodule

bind ty_fps_top tb_fps_cover u_cover (.*);
