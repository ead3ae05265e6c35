// Attention datapath against a double precision softmax

module tb_attn;
  import ty_pta_pkg::*;

  localparam int unsigned QUERIES = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  job_cfg_t   cfg;
  logic       start = 1'b0;
  logic       qrow_valid = 1'b0;
  logic       qrow_ready;
  qrow_t      qrow;
  logic       k_valid = 1'b0;
  logic       k_ready;
  kv_beat_t   k_beat;
  logic       vreq_valid;
  query_idx_t vreq_qidx;
  logic       v_valid = 1'b0;
  logic       v_ready;
  kv_beat_t   v_beat;
  logic       res_valid;
  attn_res_t  res;
  logic       busy_evt;
  logic       err_valid;
  logic       bias_req_valid;
  rd_req_t    bias_req;

  ty_attn #(
    .BIAS_EN(1'b1)
  ) u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_flush          (1'b0),
    .i_start          (start),
    .i_cfg            (cfg),
    .o_bias_req_valid (bias_req_valid),
    .i_bias_req_ready (1'b1),
    .o_bias_req       (bias_req),
    .i_bias_beat_valid(1'b0),
    .i_bias_beat      ('0),
    .o_err_valid      (err_valid),
    .i_qrow_valid     (qrow_valid),
    .o_qrow_ready     (qrow_ready),
    .i_qrow           (qrow),
    .i_k_valid        (k_valid),
    .o_k_ready        (k_ready),
    .i_k              (k_beat),
    .o_vreq_valid     (vreq_valid),
    .i_vreq_ready     (1'b1),
    .o_vreq_qidx      (vreq_qidx),
    .i_v_valid        (v_valid),
    .o_v_ready        (v_ready),
    .i_v              (v_beat),
    .o_res_valid      (res_valid),
    .i_res_ready      (1'b1),
    .o_res            (res),
    .o_evt_mac_busy   (busy_evt)
  );

  // Scene
  int          k_sel;
  int          c_chan;
  int          h_heads;
  real         scale;
  byte         q_val[QUERIES][64];
  byte         k_val[QUERIES][32][64];
  byte         v_val[QUERIES][32][64];
  int          n_sel[QUERIES];
  int          errors = 0;
  int          checked = 0;
  query_idx_t  vreq_list[$];

  task automatic make_scene(int mode);
    for (int q = 0; q < QUERIES; q++) begin
      n_sel[q] = (q == 3) ? 0 : $urandom_range(k_sel, 1);
      for (int c = 0; c < 64; c++) q_val[q][c] = byte'($urandom);
      for (int j = 0; j < 32; j++) begin
        for (int c = 0; c < 64; c++) begin
          k_val[q][j][c] = byte'($urandom);
          v_val[q][j][c] = byte'($urandom);
          if (mode == 1) begin
            q_val[q][c]    = 8'sd127;
            k_val[q][j][c] = (c == 0) ? byte'(127 - j % 3) : 8'sd127;
          end
        end
      end
    end
  endtask

  // Reference: float64 softmax, UQ0.16 weights, exact accumulators
  task automatic check_query(int q, attn_res_t beats[4]);
    int   d;
    real  logit[32];
    real  z;
    real  zmax;
    real  sum;
    real  w;
    real  acc_ref;
    real  tol;
    longint got;
    d = c_chan / h_heads;
    for (int h = 0; h < h_heads; h++) begin
      zmax = -1.0e300;
      for (int j = 0; j < n_sel[q]; j++) begin
        logit[j] = 0.0;
        for (int c = h * d; c < (h + 1) * d; c++) logit[j] += real'(q_val[q][c]) * real'(k_val[q][j][c]);
        z = logit[j] * scale;
        if (z > zmax) zmax = z;
      end
      sum = 0.0;
      for (int j = 0; j < n_sel[q]; j++) sum += $exp(logit[j] * scale - zmax);
      got = beats[0].wsum[h];
      if (n_sel[q] == 0 ? got != 0 : (got > 65536 + n_sel[q] || got < 65536 - n_sel[q])) begin
        errors++;
        $display("FAIL query %0d head %0d weight sum %0d with %0d keys", q, h, got, n_sel[q]);
      end
      for (int c = h * d; c < (h + 1) * d; c++) begin
        acc_ref = 0.0;
        tol     = 1.0;
        for (int j = 0; j < n_sel[q]; j++) begin
          w = $exp(logit[j] * scale - zmax) / sum * 65536.0;
          if (w > 65535.0) w = 65535.0;
          acc_ref += w * real'(v_val[q][j][c]);
          tol += 0.51 * ((v_val[q][j][c] < 0) ? -real'(v_val[q][j][c]) : real'(v_val[q][j][c]));
        end
        got = longint'($signed(beats[c/16].acc[c%16]));
        checked++;
        if ((real'(got) - acc_ref > tol) || (acc_ref - real'(got) > tol)) begin
          errors++;
          if (errors < 20)
            $display("FAIL query %0d channel %0d acc %0d, reference %0.2f, tolerance %0.2f", q, c,
                     got, acc_ref, tol);
        end
      end
    end
  endtask

  // Producers
  task automatic drive_queries();
    fork
      begin
        for (int q = 0; q < QUERIES; q++) begin
          qrow.qidx = query_idx_t'(q);
          for (int c = 0; c < 64; c++) qrow.q[c] = q_val[q][c];
          qrow_valid = 1'b1;
          do @(posedge clk); while (!qrow_ready);
          #0.1 qrow_valid = 1'b0;
        end
      end
      begin
        for (int q = 0; q < QUERIES; q++) begin
          int beats;
          beats = (n_sel[q] + 3) / 4;
          if (beats == 0) beats = 1;
          for (int b = 0; b < beats; b++) begin
            k_beat       = '0;
            k_beat.qidx  = query_idx_t'(q);
            k_beat.first = (b == 0);
            k_beat.last  = (b == beats - 1);
            for (int g = 0; g < 4; g++) begin
              k_beat.valid[g] = (4 * b + g < n_sel[q]);
              for (int c = 0; c < 64; c++) k_beat.row[g][c] = k_val[q][(4*b+g)%32][c];
            end
            k_valid = 1'b1;
            do @(posedge clk); while (!k_ready);
            #0.1 k_valid = 1'b0;
          end
        end
      end
      begin
        for (int n = 0; n < QUERIES; n++) begin
          int q;
          int beats;
          while (vreq_list.size() == 0) @(posedge clk);
          q = vreq_list.pop_front();
          beats = (n_sel[q] + 3) / 4;
          if (beats == 0) beats = 1;
          for (int b = 0; b < beats; b++) begin
            v_beat       = '0;
            v_beat.qidx  = query_idx_t'(q);
            v_beat.first = (b == 0);
            v_beat.last  = (b == beats - 1);
            for (int g = 0; g < 4; g++) begin
              v_beat.valid[g] = (4 * b + g < n_sel[q]);
              for (int c = 0; c < 64; c++) v_beat.row[g][c] = v_val[q][(4*b+g)%32][c];
            end
            v_valid = 1'b1;
            do @(posedge clk); while (!v_ready);
            #0.1 v_valid = 1'b0;
          end
        end
      end
    join
  endtask

  always @(posedge clk) if (rst_n && vreq_valid) vreq_list.push_back(vreq_qidx);

  // Results
  task automatic collect();
    attn_res_t beats[4];
    int        per_query;
    per_query = (c_chan + 15) / 16;
    for (int q = 0; q < QUERIES; q++) begin
      for (int b = 0; b < per_query; b++) begin
        do @(posedge clk); while (!res_valid);
        beats[b] = res;
      end
      check_query(q, beats);
    end
  endtask

  task automatic run_job(int kcode, int clog2, int hlog2, real job_scale, int mode);
    int unsigned cycles;
    int unsigned busy;
    cfg           = '0;
    cfg.opcode    = OP_ATTN;
    cfg.k_log2_div8 = 2'(kcode);
    cfg.c_log2    = 3'(clog2);
    cfg.h_log2    = 2'(hlog2);
    k_sel         = 8 << kcode;
    c_chan        = 1 << clog2;
    h_heads       = 1 << hlog2;
    scale         = job_scale;
    for (int h = 0; h < 8; h++) cfg.head_scale[h] = $shortrealtobits(shortreal'(job_scale));
    make_scene(mode);
    $display("tb_attn: job k=%0d C=%0d H=%0d scale %g mode %0d", k_sel, c_chan, h_heads, scale,
             mode);
    @(posedge clk);
    #0.1 start = 1'b1;
    @(posedge clk);
    #0.1 start = 1'b0;
    cycles = 0;
    busy   = 0;
    fork
      drive_queries();
      collect();
      begin
        forever begin
          @(posedge clk);
          cycles++;
          busy += busy_evt;
          if (cycles > 20000) begin
            $error("tb_attn: watchdog expired");
            $finish;
          end
        end
      end
    join_any
    wait fork;
    disable fork;
  endtask

  initial begin
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    run_job(1, 6, 2, 1.0 / 64.0, 0);
    run_job(0, 5, 3, 1.0 / 16.0, 0);
    run_job(2, 6, 0, 1.0 / 256.0, 0);
    run_job(1, 6, 1, 64.0, 0);
    run_job(1, 6, 0, 1.1, 1);
    $display("tb_attn: %0d channels checked", checked);
    if (errors != 0) $error("tb_attn: %0d failures", errors);
    else $display("tb_attn: PASS");
    $finish;
  end

endmodule
