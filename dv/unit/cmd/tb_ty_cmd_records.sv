// Record counts across a flush

module tb_ty_cmd_records;
  import ty_pta_pkg::*;

  localparam string TB_NAME = "tb_ty_cmd_records";
  localparam int unsigned RUN_LIMIT = 200000;
  localparam int unsigned VOXELS = 7;
  localparam int unsigned PAGES = 3;
  localparam int unsigned STASH_HIGH = 0;
  localparam int unsigned WRITE_DELAY = 200;
  localparam int unsigned ACCESS_GAP = 1;
  localparam int unsigned HEAD_LIMIT = 20000;
  localparam int unsigned HEAD_GAP = 4;
  localparam bit OUT_WRITER = 1'b1;
  localparam int unsigned QUERIES = 24;
  localparam int unsigned FEED_GAP = 20;
  localparam int unsigned BUILD_CYCLES = 20;
  localparam int unsigned ABORT_AFTER = 4;

  // Job units
  perf_evt_t evt;
  logic      build_done = 1'b0;
  logic      build_err_valid = 1'b0;
  error_e    build_err_code = ERR_NONE;
  logic      attn_done;
  logic      attn_err_valid = 1'b0;
  logic      evt_query;

  // Output writer inputs
  logic      meta_valid = 1'b0;
  logic      meta_ready;
  rec_meta_t meta;
  logic      res_valid = 1'b0;
  logic      res_ready;
  attn_res_t res;

  `include "tb_ty_cmd_harness.svh"

  always_comb begin
    evt            = '0;
    evt.query_done = evt_query;
  end

  ty_out u_out (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flush        (flush),
    .i_start        (attn_start),
    .i_cfg          (cfg),
    .i_meta_valid   (meta_valid),
    .o_meta_ready   (meta_ready),
    .i_meta         (meta),
    .i_res_valid    (res_valid),
    .o_res_ready    (res_ready),
    .i_res          (res),
    .o_wr_req_valid (wr_req_valid[WR_OUT]),
    .i_wr_req_ready (wr_req_ready[WR_OUT]),
    .o_wr_req       (wr_req[WR_OUT]),
    .o_wr_beat_valid(wr_beat_valid[WR_OUT]),
    .i_wr_beat_ready(wr_beat_ready[WR_OUT]),
    .o_wr_beat      (wr_beat[WR_OUT]),
    .i_wr_done      (wr_done[WR_OUT]),
    .o_done         (attn_done),
    .o_evt_query    (evt_query)
  );

  // ---------------------------------------------------------------- record responses seen on B
  int unsigned last_w_out = 0;
  int unsigned out_responses = 0;
  int unsigned out_errors = 0;
  int unsigned flush_responses = 0;
  int unsigned idle_after_response = 0;
  logic        out_b_d = 1'b0;
  logic        wr_idle_d = 1'b0;

  // Count the record bursts whose last W beat has been sent
  task automatic observe_write(addr_t addr, logic [AXI_ID_W-1:0] id, bit last);
    if (last && id == AXI_ID_W'(WR_OUT)) last_w_out++;
  endtask

  // Count record responses, and those followed in the next cycle by the write master's idle
  always @(posedge i_clk) begin
    out_b_d   <= bvalid_m && bid_m == AXI_ID_W'(WR_OUT);
    wr_idle_d <= wr_idle;
    if (bvalid_m && bid_m == AXI_ID_W'(WR_OUT)) begin
      out_responses++;
      if (bresp_m[1]) out_errors++;
      if (flush) flush_responses++;
    end
    if (out_b_d && wr_idle && !wr_idle_d && flush) idle_after_response++;
  end

  // ---------------------------------------------------------------- stub units
  int unsigned feed_left = 0;
  int unsigned feed_wait = 0;
  int unsigned feed_query = 0;
  int unsigned build_wait = 0;

  // Hand ty_out one record every FEED_GAP cycles. The flush empties the upstream units, and
  // the reset holds the build stub as well.
  always @(posedge i_clk) begin
    build_done <= 1'b0;
    if (i_rst_n && build_start) build_wait = BUILD_CYCLES;
    else if (build_wait == 1) build_done <= 1'b1;
    if (build_wait != 0) build_wait--;

    if (!i_rst_n || flush) begin
      meta_valid <= 1'b0;
      res_valid  <= 1'b0;
      feed_left = 0;
    end else begin
      if (attn_start) begin
        feed_left  = cfg.count;
        feed_query = 0;
        feed_wait  = FEED_GAP;
      end
      if (meta_valid && meta_ready) meta_valid <= 1'b0;
      if (res_valid && res_ready) res_valid <= 1'b0;
      if (!(meta_valid && !meta_ready) && !(res_valid && !res_ready) && feed_left != 0) begin
        if (feed_wait != 0) begin
          feed_wait--;
        end else begin
          meta        <= '0;
          meta.qidx   <= query_idx_t'(feed_query);
          meta.found  <= CAND_CNT_W'(8);
          meta.n_sel  <= SEL_CNT_W'(8);
          res         <= '0;
          res.first   <= 1'b1;
          res.last    <= 1'b1;
          res.wsum[0] <= WSUM_W'(65536);
          res.acc[0]  <= ACC_W'(feed_query + 1);
          meta_valid  <= 1'b1;
          res_valid   <= 1'b1;
          feed_query++;
          feed_left--;
          feed_wait = FEED_GAP;
        end
      end
    end
  end

  // ---------------------------------------------------------------- descriptors
  function automatic logic [23:0][31:0] build_desc();
    logic [23:0][31:0] w = '0;
    w[DW_CTRL]        = 32'(OP_BUILD);
    w[DW_COUNT]       = 32'd100 | (32'd3 << 16);
    w[DW_SRC]         = 32'h1000;
    w[DW_AUX]         = 32'h2000;
    w[DW_COORD]       = 32'h3000;
    w[DW_POOL_RADIUS] = 32'd100;
    return w;
  endfunction

  // k = 8, C = 4, H = 1, no bias or radius
  function automatic logic [23:0][31:0] attn_desc(addr_t out_base);
    logic [23:0][31:0] w = '0;
    w[DW_CTRL] = 32'(OP_ATTN) | (32'd0 << DW0_K_LSB) | (32'd2 << DW0_C_LSB) | (32'd0 << DW0_H_LSB);
    w[DW_COUNT] = QUERIES;
    w[DW_SRC] = 32'h1_0000;
    w[DW_AUX] = 32'h2_0000;
    w[DW_COORD] = 32'h3_0000;
    w[DW_KV] = 32'h4_0000;
    w[DW_OUT] = out_base[31:0];
    w[DW_OUT+1] = 32'(out_base[AXI_ADDR_W-1:32]);
    w[DW_OUT_SCALE] = 32'h3F80_0000;
    w[DW_HEAD_SCALE] = 32'h3E00_0000;
    return w;
  endfunction

  // Run descriptor index as an attention job and compare word 25 and PERF_QUERIES with the
  // record responses that the memory sent
  task automatic attn_job(int unsigned index, addr_t out_base, error_e code, bit abort,
                          string what);
    logic  [31:0] queries_before;
    logic  [31:0] queries_after;
    logic  [ 1:0] resp;
    beat_t        status;
    put_desc(index, attn_desc(out_base));
    reg_read(12'h044, queries_before, resp);
    out_responses       = 0;
    out_errors          = 0;
    flush_responses     = 0;
    idle_after_response = 0;
    last_w_out          = 0;
    reg_write(12'h024, index + 1);
    if (abort) begin
      wait (last_w_out >= ABORT_AFTER);
      reg_write(12'h008, 32'h3);
    end
    wait_head(index + 1);
    reg_read(12'h044, queries_after, resp);
    status = mem_beat(desc_addr(index) + 96);
    $display(
        "tb_ty_cmd_records: %s: code %0d, %0d record responses (%0d errors, %0d in the flush), word 25 %0d, PERF_QUERIES up %0d",
        what, status[7:0], out_responses, out_errors, flush_responses, status[63:32],
        queries_after - queries_before);
    if (status[31:0] !== {1'b1, 23'd0, code})
      fail($sformatf("%s: status word 24 %h, expected code %0d", what, status[31:0], code));
    if (status[63:32] !== out_responses)
      fail($sformatf(
           "%s: word 25 %0d, %0d record responses were sent", what, status[63:32], out_responses));
    if (queries_after - queries_before !== out_responses)
      fail($sformatf(
           "%s: PERF_QUERIES up %0d, %0d record responses were sent",
           what,
           queries_after - queries_before,
           out_responses
           ));
    if (code != ERR_NONE) begin
      if (flush_responses == 0)
        fail($sformatf("%s: no record response arrived in the flush", what));
      if (idle_after_response == 0)
        fail($sformatf("%s: the write master never went idle right after a record response", what));
      reg_write(12'h008, 32'h5);
    end
  endtask

  initial begin
    logic [31:0] data;
    logic [ 1:0] resp;

    $display("tb_ty_cmd_records: reset, ring and table");
    start_test();
    reg_write(12'h018, RING[31:0]);
    reg_write(12'h01C, 32'(RING[AXI_ADDR_W-1:32]));
    reg_write(12'h020, 32'h4);
    reg_write(12'h008, 32'h1);
    put_desc(0, build_desc());
    reg_write(12'h024, 32'd1);
    wait_head(1);
    reg_read(12'h00C, data, resp);
    if (!data[2]) fail("no valid table after the build");

    $display("tb_ty_cmd_records: every response OKAY");
    attn_job(1, 40'h00_0005_0000, ERR_NONE, 1'b0, "no error");
    if (out_responses != QUERIES)
      fail($sformatf("%0d record responses, expected %0d", out_responses, QUERIES));

    $display("tb_ty_cmd_records: SLVERR on the third record");
    bad_write = 40'h00_0006_0000 + addr_t'(2 << 8);
    attn_job(2, 40'h00_0006_0000, ERR_BUS, 1'b0, "SLVERR");
    bad_write = '1;
    reg_read(12'h030, data, resp);
    if (data[7:0] != 8'(ERR_BUS)) fail($sformatf("ERR_INFO %h after SLVERR", data));

    $display("tb_ty_cmd_records: ABORT with records in flight");
    attn_job(3, 40'h00_0007_0000, ERR_ABORTED, 1'b1, "ABORT");

    $display("tb_ty_cmd_records: a clean job after both");
    attn_job(4, 40'h00_0008_0000, ERR_NONE, 1'b0, "after the flushes");

    end_test();
  end

endmodule
