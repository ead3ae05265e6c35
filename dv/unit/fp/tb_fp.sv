// Exp and reciprocal units against double precision

module tb_fp;
  import tb_fp32_pkg::*;

  localparam int unsigned EXP_LATENCY = ty_attn_pkg::FP_EXP_LAT;
  localparam int unsigned RECIP_LATENCY = ty_attn_pkg::FP_RECIP_LAT;
  localparam int unsigned ARITH_LATENCY = ty_attn_pkg::FP_ADD_LAT;
  localparam real LIMIT_ULP = 2.0;
  localparam real FLUSH_EDGE = 1.1754943508222875e-38;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        arith_valid = 1'b0;
  logic        exp_valid = 1'b0;
  logic        recip_valid = 1'b0;
  logic        add_valid_out;
  logic        mul_valid_out;
  logic        exp_valid_out;
  logic        recip_valid_out;
  logic [31:0] exp_in;
  logic [31:0] exp_out;
  logic [31:0] recip_in;
  logic [31:0] recip_out;

  logic [31:0] add_a;
  logic [31:0] add_b;
  logic [31:0] add_out;
  logic [31:0] mul_out;

  always #1 clk = ~clk;

  ty_fp_add u_add (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(arith_valid),
      .i_a    (add_a),
      .i_b    (add_b),
      .o_valid(add_valid_out),
      .o_s    (add_out)
  );

  ty_fp_mul u_mul (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(arith_valid),
      .i_a    (add_a),
      .i_b    (add_b),
      .o_valid(mul_valid_out),
      .o_p    (mul_out)
  );

  ty_fp_exp u_exp (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(exp_valid),
      .i_a    (exp_in),
      .o_valid(exp_valid_out),
      .o_p    (exp_out)
  );

  ty_fp_recip u_recip (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(recip_valid),
      .i_x    (recip_in),
      .o_valid(recip_valid_out),
      .o_r    (recip_out)
  );

  int unsigned        count = 200000;
  int unsigned        stride = 64;
  int unsigned        errors = 0;
  real                exp_worst = 0.0;
  real                recip_worst = 0.0;
  logic        [31:0] exp_worst_in;
  logic        [31:0] recip_worst_in;

  function automatic real to_real(logic [31:0] bits);
    return real_of(bits);
  endfunction

  function automatic logic [31:0] to_bits(real value);
    return bits32(value);
  endfunction

  // One unit in the last place of an FP32 value near expected, expected > 0
  function automatic real ulp_of(real expected);
    real scale;
    scale = 1.0;
    while (scale > expected) scale = scale / 2.0;
    while (scale * 2.0 <= expected) scale = scale * 2.0;
    return scale / 8388608.0;
  endfunction

  // Error in ulps, with results below the normal range expected as zero
  function automatic real ulp_error(real expected, logic [31:0] got);
    real value;
    value = to_real(got);
    if (expected < 0.0) begin
      expected = -expected;
      value    = -value;
    end
    if (expected < FLUSH_EDGE) begin
      if (got[30:0] == '0) return 0.0;
      return (expected > FLUSH_EDGE * (1.0 - 1.0e-6)) ? 0.0 : 1.0e9;
    end
    return ((value > expected) ? value - expected : expected - value) / ulp_of(expected);
  endfunction

  function automatic real bounded_exp(real a);
    return $exp(a);
  endfunction

  // Check one result of each unit
  task automatic check_exp(logic [31:0] arg, logic [31:0] got);
    real err;
    err = ulp_error(bounded_exp(to_real(arg)), got);
    if (err > exp_worst) begin
      exp_worst    = err;
      exp_worst_in = arg;
    end
    if (err > LIMIT_ULP) begin
      errors++;
      if (errors < 20)
        $display(
            "FAIL exp(%h = %g) gave %h = %g, %0.3f ulp", arg, to_real(arg), got, to_real(got), err
        );
    end
  endtask

  task automatic check_recip(logic [31:0] arg, logic [31:0] got);
    real err;
    err = ulp_error(1.0 / to_real(arg), got);
    if (err > recip_worst) begin
      recip_worst    = err;
      recip_worst_in = arg;
    end
    if (err > LIMIT_ULP) begin
      errors++;
      if (errors < 20)
        $display(
            "FAIL recip(%h = %g) gave %h = %g, %0.3f ulp", arg, to_real(arg), got, to_real(got), err
        );
    end
  endtask

  // Stimulus lists
  logic [31:0] exp_args  [$];
  logic [31:0] recip_args[$];

  task automatic build_exp_args();
    real         x;
    logic [31:0] bits;
    exp_args.push_back(32'h0000_0000);
    exp_args.push_back(32'h8000_0000);
    exp_args.push_back(32'h8000_0001);
    exp_args.push_back(32'h8080_0000);
    exp_args.push_back(32'hb300_0000);
    exp_args.push_back(32'hb380_0000);
    exp_args.push_back(32'hbf80_0000);
    exp_args.push_back(32'hbf31_7218);
    exp_args.push_back(to_bits(-87.33654475));
    exp_args.push_back(to_bits(-87.3365));
    exp_args.push_back(to_bits(-87.0));
    exp_args.push_back(32'hc2ae_ac50);
    exp_args.push_back(32'hc2ae_ac4f);

    // Multiples of ln 2 and their neighbours
    for (int n = 1; n <= 125; n++) begin
      bits = to_bits(-real'(n) * 0.6931471805599453);
      exp_args.push_back(bits);
      exp_args.push_back(bits + 1);
      exp_args.push_back(bits - 1);
    end

    // Dense random over the range, then random bit patterns for small arguments
    for (int i = 0; i < count; i++) begin
      x = real'($urandom) / 4294967296.0 * 87.33654;
      exp_args.push_back(to_bits(-x));
    end
    for (int i = 0; i < count / 4; i++) begin
      bits = {1'b1, 8'($urandom_range(133, 90)), 23'($urandom)};
      if (to_real(bits) >= -87.33654) exp_args.push_back(bits);
    end
  endtask

  task automatic build_recip_args();
    recip_args.push_back(32'h3f80_0000);
    recip_args.push_back(32'h3fff_ffff);
    recip_args.push_back(32'h4000_0000);
    recip_args.push_back(32'h0080_0000);
    recip_args.push_back(32'h7f7f_ffff);
    recip_args.push_back(32'h7e80_0000);
    recip_args.push_back(32'h7e80_0001);
    recip_args.push_back(32'hbfc0_0000);
    recip_args.push_back(32'h41ff_ffff);

    // One binade with a fixed stride, then random over all normal values
    for (int m = 0; m < (1 << 23); m += stride) recip_args.push_back({9'h07f, 23'(m)});
    for (int m = 0; m < (1 << 23); m += 997) recip_args.push_back({9'h083, 23'(m)});
    for (int i = 0; i < count; i++)
      recip_args.push_back({1'($urandom), 8'($urandom_range(254, 1)), 23'($urandom)});
  endtask

  // Random operand pairs: the sum must match the correctly rounded FP32
  // sum bit for bit, and so must the product while it stays normal
  function automatic logic [31:0] random_operand();
    logic [31:0] bits;
    bits = $urandom;
    case ($urandom_range(
        3, 0
    ))
      0: bits[30:23] = 8'($urandom_range(140, 114));
      1: bits[30:23] = 8'($urandom_range(254, 1));
      2: bits[30:23] = 8'($urandom_range(30, 0));
      default: bits[30:23] = 8'($urandom_range(130, 124));
    endcase
    return bits;
  endfunction

  task automatic check_arith();
    logic [31:0] a_pipe[ARITH_LATENCY];
    logic [31:0] b_pipe[ARITH_LATENCY];
    int unsigned arith_errors;
    int unsigned products;
    arith_errors = 0;
    products     = 0;
    arith_valid  = 1'b1;
    for (int unsigned c = 0; c < count + ARITH_LATENCY; c++) begin
      add_a = random_operand();
      add_b = random_operand();
      if (c % 3 == 0) add_b = {~add_a[31], add_a[30:23], 23'($urandom)};
      if (c % 17 == 0) add_b = {~add_a[31], add_a[30:0]};
      @(negedge clk);
      if (c >= ARITH_LATENCY - 1) begin
        real         a;
        real         b;
        logic [31:0] sum_ref;
        logic [31:0] prod_ref;
        a       = to_real(a_pipe[ARITH_LATENCY-2]);
        b       = to_real(b_pipe[ARITH_LATENCY-2]);
        sum_ref = to_bits(a + b);
        if (sum_ref[30:0] == '0) sum_ref = add_out[31] ? 32'h8000_0000 : 32'h0;
        if (add_out != sum_ref) begin
          arith_errors++;
          if (arith_errors < 10)
            $display(
                "FAIL add %h + %h gave %h, expected %h",
                a_pipe[ARITH_LATENCY-2],
                b_pipe[ARITH_LATENCY-2],
                add_out,
                sum_ref
            );
        end
        prod_ref = to_bits(a * b);
        if (a_pipe[ARITH_LATENCY-2][30:23] != '0 && b_pipe[ARITH_LATENCY-2][30:23] != '0
            && prod_ref[30:23] != '0 && prod_ref[30:23] != '1) begin
          products++;
          if (mul_out != prod_ref) begin
            arith_errors++;
            if (arith_errors < 10)
              $display(
                  "FAIL mul %h * %h gave %h, expected %h",
                  a_pipe[ARITH_LATENCY-2],
                  b_pipe[ARITH_LATENCY-2],
                  mul_out,
                  prod_ref
              );
          end
        end
      end
      for (int i = ARITH_LATENCY - 1; i > 0; i--) begin
        a_pipe[i] = a_pipe[i-1];
        b_pipe[i] = b_pipe[i-1];
      end
      a_pipe[0] = add_a;
      b_pipe[0] = add_b;
    end
    $display("tb_fp: %0d sums and %0d products checked, %0d wrong", count, products, arith_errors);

    // Drain, then drive random operands with no valid and expect both outputs held
    arith_valid = 1'b0;
    repeat (ARITH_LATENCY) @(negedge clk);
    begin
      logic [31:0] add_held;
      logic [31:0] mul_held;
      add_held = add_out;
      mul_held = mul_out;
      for (int c = 0; c < 64; c++) begin
        add_a = $urandom;
        add_b = $urandom;
        @(negedge clk);
        if (add_out !== add_held || mul_out !== mul_held || add_valid_out || mul_valid_out) begin
          arith_errors++;
          $display("FAIL idle add and multiply outputs moved: %h %h, valids %b %b", add_out,
                   mul_out, add_valid_out, mul_valid_out);
        end
      end
    end
    $display("tb_fp: idle add and multiply outputs checked for 64 cycles");
    errors += arith_errors;
  endtask

  // Drive every argument and check each result at the unit's latency
  initial begin
    logic        [31:0] exp_pipe       [  EXP_LATENCY];
    logic        [31:0] recip_pipe     [RECIP_LATENCY];
    logic               exp_live       [  EXP_LATENCY];
    logic               recip_live     [RECIP_LATENCY];
    int unsigned        cycles;
    int unsigned        exp_next;
    int unsigned        recip_next;
    // Sums and products share one operand pipe
    if (ty_attn_pkg::FP_MUL_LAT != ARITH_LATENCY)
      $error("tb_fp: add and multiply latencies differ");
    void'($value$plusargs("count=%d", count));
    void'($value$plusargs("stride=%d", stride));
    build_exp_args();
    build_recip_args();
    $display("tb_fp: %0d exp arguments, %0d reciprocal arguments", exp_args.size(),
             recip_args.size());
    foreach (exp_live[i]) exp_live[i] = 1'b0;
    foreach (recip_live[i]) recip_live[i] = 1'b0;
    exp_next   = 0;
    recip_next = 0;
    repeat (2) @(negedge clk);
    rst_n  = 1'b1;

    // Every seventh cycle issues nothing and drives random operands, which
    // the outputs must not follow
    cycles = (exp_args.size() > recip_args.size()) ? exp_args.size() : recip_args.size();
    cycles = cycles + cycles / 6 + EXP_LATENCY + 1;
    for (int unsigned c = 0; c < cycles; c++) begin
      logic [31:0] exp_held;
      logic [31:0] recip_held;
      logic        idle;
      idle        = (c % 7 == 3);
      exp_valid   = !idle && (exp_next < exp_args.size());
      recip_valid = !idle && (recip_next < recip_args.size());
      exp_in      = exp_valid ? exp_args[exp_next] : $urandom;
      recip_in    = recip_valid ? recip_args[recip_next] : $urandom;
      exp_held    = exp_out;
      recip_held  = recip_out;
      @(negedge clk);
      if (exp_valid_out !== exp_live[EXP_LATENCY-2] || recip_valid_out !== recip_live[RECIP_LATENCY-2]) begin
        errors++;
        $display("FAIL cycle %0d: output valids %b %b, expected %b %b", c, exp_valid_out,
                 recip_valid_out, exp_live[EXP_LATENCY-2], recip_live[RECIP_LATENCY-2]);
      end
      if (exp_live[EXP_LATENCY-2]) check_exp(exp_pipe[EXP_LATENCY-2], exp_out);
      else if (exp_out !== exp_held) begin
        errors++;
        $display("FAIL cycle %0d: idle exp output moved from %h to %h", c, exp_held, exp_out);
      end
      if (recip_live[RECIP_LATENCY-2]) check_recip(recip_pipe[RECIP_LATENCY-2], recip_out);
      else if (recip_out !== recip_held) begin
        errors++;
        $display("FAIL cycle %0d: idle reciprocal output moved from %h to %h", c, recip_held,
                 recip_out);
      end
      for (int i = EXP_LATENCY - 1; i > 0; i--) begin
        exp_pipe[i] = exp_pipe[i-1];
        exp_live[i] = exp_live[i-1];
      end
      for (int i = RECIP_LATENCY - 1; i > 0; i--) begin
        recip_pipe[i] = recip_pipe[i-1];
        recip_live[i] = recip_live[i-1];
      end
      exp_pipe[0]   = exp_in;
      exp_live[0]   = exp_valid;
      recip_pipe[0] = recip_in;
      recip_live[0] = recip_valid;
      if (exp_valid) exp_next++;
      if (recip_valid) recip_next++;
      if (c % 100000 == 0) $display("tb_fp: cycle %0d", c);
    end
    exp_valid   = 1'b0;
    recip_valid = 1'b0;
    if (exp_next != exp_args.size() || recip_next != recip_args.size()) begin
      errors++;
      $display("FAIL only %0d exp and %0d reciprocal arguments issued", exp_next, recip_next);
    end
    check_arith();
    $display("tb_fp: exp worst %0.3f ulp at %h (%g)", exp_worst, exp_worst_in, to_real(exp_worst_in
             ));
    $display("tb_fp: reciprocal worst %0.3f ulp at %h (%g)", recip_worst, recip_worst_in, to_real(
             recip_worst_in));
    if (errors != 0) $error("tb_fp: %0d results beyond %0.1f ulp", errors, LIMIT_ULP);
    else $display("tb_fp: PASS");
    $finish;
  end

endmodule
