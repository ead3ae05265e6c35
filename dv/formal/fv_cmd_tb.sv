// Command sequencing harness under random traffic

module fv_cmd_tb;
  import ty_pta_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned EVENT_DEPTH = 2;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  ring_ctrl_t             ctrl;
  logic                   rd_req_ready;
  logic                   rd_beat_valid;
  rd_beat_t               rd_beat;
  logic                   wr_req_ready;
  logic                   wr_beat_ready;
  logic                   wr_done;
  logic                   wr_done_err;
  logic                   build_done;
  logic                   build_err_valid;
  error_e                 build_err_code;
  logic                   attn_done;
  logic                   attn_err_valid;
  logic                   rd_idle;
  logic                   wr_idle;
  logic                   rd_err;
  logic                   wr_err;
  perf_evt_t              evt;
  int unsigned            seed;

  // Memory and unit models
  int unsigned            beats_due;
  int unsigned            beats_due_q;
  int unsigned            beats_sent;
  logic                   req_taken;
  logic                   beat_taken;
  int unsigned            answer_wait;
  int unsigned            job_wait;
  logic                   job_running;
  int unsigned            idle_run;
  logic                   events_open;
  int unsigned            retired;
  int unsigned            waits;
  int unsigned            errors;

  always #1 clk = !clk;

  fv_cmd u_fv (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_ctrl           (ctrl),
    .i_rd_req_ready   (rd_req_ready),
    .i_rd_beat_valid  (rd_beat_valid),
    .i_rd_beat        (rd_beat),
    .i_wr_req_ready   (wr_req_ready),
    .i_wr_beat_ready  (wr_beat_ready),
    .i_wr_done        (wr_done),
    .i_wr_done_err    (wr_done_err),
    .i_build_done     (build_done),
    .i_build_err_valid(build_err_valid),
    .i_build_err_code (build_err_code),
    .i_build_voxels   ('0),
    .i_build_pages    ('0),
    .i_attn_done      (attn_done),
    .i_attn_err_valid (attn_err_valid),
    .i_rd_idle        (rd_idle),
    .i_wr_idle        (wr_idle),
    .i_rd_err         (rd_err),
    .i_wr_err         (wr_err),
    .i_evt            (evt)
  );

  // The write master is ready for the status client only while offered a request
  logic req_gate;
  logic beat_gate;

  assign wr_req_ready  = u_fv.wr_req_valid && req_gate;
  assign wr_beat_ready = u_fv.wr_beat_valid && beat_gate;

  // The read side is idle once every descriptor beat has returned. Take the count from
  // a copy updated after the edge, because the blocking count races with the sequencer.
  assign rd_idle = (beats_due_q == 0) && !(u_fv.rd_req_valid && rd_req_ready);

  // Descriptor: mostly well formed build and attention jobs, WAIT set often
  logic [DESC_BYTES/4-1:0][31:0] desc;

  task automatic new_desc();
    for (int w = 0; w < DESC_BYTES / 4; w++) desc[w] = $urandom;
    for (int w = DW_SRC; w <= DW_BIAS; w += 2) desc[w][9:0] = '0;
    desc[DW_CTRL] = '0;
    desc[DW_CTRL][DW0_OPCODE_LSB+:4] = (($urandom % 3) == 0) ? OP_ATTN : OP_BUILD;
    desc[DW_CTRL][DW0_IRQ] = $urandom;
    desc[DW_CTRL][DW0_WAIT] = ($urandom % 2) == 0;
    desc[DW_CTRL][DW0_K_LSB+:2] = 2'd1;
    desc[DW_CTRL][DW0_C_LSB+:3] = 3'd6;
    desc[DW_CTRL][DW0_H_LSB+:2] = 2'($urandom);
    if (($urandom % 20) == 0) desc[DW_CTRL][DW0_OPCODE_LSB+:4] = 4'hF;
    for (int w = DW_OUT_SCALE; w < DW_HEAD_SCALE + MAX_H; w++) desc[w] = 32'h3F80_0000;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_due   = 0;
      beats_sent  = 0;
      req_taken   = 1'b0;
      beat_taken  = 1'b0;
      answer_wait = 0;
      job_wait    = 0;
      job_running = 1'b0;
      idle_run    = 0;
      events_open = 1'b0;
      ctrl        <= '0;
      rd_beat_valid <= 1'b0;
      wr_done     <= 1'b0;
      wr_done_err <= 1'b0;
      build_done  <= 1'b0;
      attn_done   <= 1'b0;
    end else begin
      // Ring control: tail runs ahead of head, release near head
      ctrl.enable    <= ($urandom % 50) != 0;
      ctrl.ring_log2 <= 4'd3;
      ctrl.ring_base <= '0;
      ctrl.abort     <= ($urandom % 3000) == 0;
      ctrl.resume    <= u_fv.stat.halted && ($urandom % 20) == 0;
      if (($urandom % 30) == 0) ctrl.tail <= u_fv.stat.head + ($urandom % 4);
      if (($urandom % 40) == 0) ctrl.release_count <= u_fv.stat.head + 32'($urandom % 3) - 32'd1;
      if (u_fv.stat.set_error) errors++;
      if (u_fv.advance) retired++;
      if (u_fv.start && u_fv.wait_flag_r) waits++;

      // Descriptor fetch: four beats with gaps
      if (rd_beat_valid) begin
        beats_due--;
        beats_sent++;
      end
      if (u_fv.rd_req_valid && rd_req_ready) begin
        beats_due  = DESC_BEATS;
        beats_sent = 0;
        new_desc();
      end
      rd_req_ready <= ($urandom % 3) != 0;
      if (beats_due != 0 && ($urandom % 3) != 0) begin
        rd_beat_valid  <= 1'b1;
        rd_beat.data   <= desc[beats_sent*8+:8];
        rd_beat.last   <= beats_due == 1;
        rd_beat.err    <= 1'b0;
        rd_beat.sub_id <= '0;
      end else begin
        rd_beat_valid <= 1'b0;
      end

      // Status write: a response some cycles after address and beat
      if (u_fv.wr_req_valid && wr_req_ready) req_taken = 1'b1;
      if (u_fv.wr_beat_valid && wr_beat_ready) beat_taken = 1'b1;
      req_gate      <= ($urandom % 2) == 0;
      beat_gate     <= ($urandom % 2) == 0;
      wr_done       <= 1'b0;
      wr_done_err   <= 1'b0;
      if (req_taken && beat_taken && !wr_done) begin
        if (answer_wait == 0) begin
          wr_done     <= 1'b1;
          wr_done_err <= ($urandom % 40) == 0;
          req_taken   = 1'b0;
          beat_taken  = 1'b0;
          answer_wait = $urandom % 6;
        end else begin
          answer_wait--;
        end
      end

      // Jobs end some cycles after their start, now and then with an error
      build_done      <= 1'b0;
      attn_done       <= 1'b0;
      build_err_valid <= 1'b0;
      attn_err_valid  <= 1'b0;
      if (u_fv.start) begin
        job_running = 1'b1;
        job_wait    = $urandom % 30;
      end else if (job_running) begin
        if (job_wait == 0) begin
          job_running = 1'b0;
          if (($urandom % 15) == 0) begin
            build_err_valid <= 1'b1;
            attn_err_valid  <= 1'b1;
          end else begin
            build_done <= 1'b1;
            attn_done  <= 1'b1;
          end
        end else begin
          job_wait--;
        end
      end
      if (u_fv.flush) job_running = 1'b0;

      // Job events come from a started job, and after its end only from responses in
      // flight, at most EVENT_DEPTH cycles into a run of idle cycles of both masters
      idle_run = (rd_idle && wr_idle) ? idle_run + 1 : 0;
      if (u_fv.start) events_open = 1'b1;
      else if (!job_running && idle_run >= EVENT_DEPTH) events_open = 1'b0;
      build_err_code <= ERR_TABLE_FULL;
      wr_idle <= ($urandom % 5) != 0;
      rd_err  <= ($urandom % 2000) == 0;
      wr_err  <= ($urandom % 2000) == 0;
      evt     <= perf_evt_t'($urandom);
      if (!events_open) begin
        evt.query_done <= 1'b0;
        evt.capped     <= 1'b0;
        evt.page_fetch <= 1'b0;
      end
    end
    beats_due_q <= beats_due;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    retired = 0;
    waits   = 0;
    errors  = 0;
    rd_req_ready    = 1'b0;
    rd_beat         = '0;
    req_gate        = 1'b0;
    beat_gate       = 1'b0;
    build_err_valid = 1'b0;
    build_err_code  = ERR_NONE;
    attn_err_valid  = 1'b0;
    wr_idle         = 1'b1;
    rd_err          = 1'b0;
    wr_err          = 1'b0;
    evt             = '0;

    // Reset, run, reset in mid-traffic, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_cmd_tb: traffic for %0d cycles", CYCLES);
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_cmd_tb: %0d descriptors retired, reset in mid-traffic", retired);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("fv_cmd_tb: %0d descriptors retired, %0d WAIT starts, %0d errors", retired, waits,
             errors);
    if (retired < 200 || waits < 20 || errors < 5) begin
      $error("fv_cmd_tb: too little traffic to exercise the properties");
    end
    $display("fv_cmd_tb: PASSED");
    $finish;
  end

endmodule
