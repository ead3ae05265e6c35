// FP32 exp of a non-positive argument

module ty_fp_exp
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
  import ty_fp_tables_pkg::*;
(
    input  logic  i_clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // The argument is never positive, so its sign is ignored
    input  fp32_t i_a,
    /* verilator lint_on UNUSEDSIGNAL */
    output fp32_t o_p
);

  // log2(e) in Q1.34 and ln(2) in Q0.32
  localparam logic [34:0] LOG2E = 35'h5c551d94b;
  localparam logic [31:0] LN2 = 32'hb17217f8;
  localparam int unsigned FIX_W = 39;

  // Fixed point magnitude, Q7.32
  logic [FIX_W-1:0] fixed;
  logic             flush;
  logic [      7:0] expo;

  always_comb begin
    expo  = i_a[30:23];
    fixed = '0;
    flush = 1'b0;
    if (expo >= 8'd134) begin
      flush = 1'b1;
    end else if (expo >= 8'd118) begin
      fixed = FIX_W'({1'b1, i_a[22:0]}) << (expo - 8'd118);
    end else if (expo > 8'd94) begin
      fixed = FIX_W'({1'b1, i_a[22:0]} >> (8'd118 - expo));
    end
  end

  // Stage 1: operand
  logic [FIX_W-1:0] fixed_r;
  logic             flush_r;
  logic             nan_r;

  always_ff @(posedge i_clk) begin
    fixed_r <= fixed;
    flush_r <= flush && !(i_a[30:23] == '1 && i_a[22:0] != '0);
    nan_r   <= (i_a[30:23] == '1) && (i_a[22:0] != '0);
  end

  // Stage 2: y = |a| log2(e), partial products
  logic [53:0] part_high_r;
  logic [54:0] part_low_r;
  logic        flush_2r;
  logic        nan_2r;

  always_ff @(posedge i_clk) begin
    part_high_r <= fixed_r[FIX_W-1:20] * LOG2E;
    part_low_r  <= fixed_r[19:0] * LOG2E;
    flush_2r    <= flush_r;
    nan_2r      <= nan_r;
  end

  // Stage 3: y in Q8.32
  // verilator lint_off UNUSEDSIGNAL
  // Only the bits of y in Q8.32 are kept
  logic [74:0] y_full;
  // verilator lint_on UNUSEDSIGNAL
  logic [39:0] y_r;
  logic        flush_3r;
  logic        nan_3r;

  assign y_full = {part_high_r, 20'b0} + 75'(part_low_r);

  always_ff @(posedge i_clk) begin
    y_r      <= y_full[73:34];
    flush_3r <= flush_2r;
    nan_3r   <= nan_2r;
  end

  // Stage 4: tables and the linear term of the remainder
  logic [32:0] coarse_r;
  logic [32:0] fine_r;
  // verilator lint_off UNUSEDSIGNAL
  // The low product bits are below the precision kept
  logic [49:0] lin_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [ 7:0] whole_r;
  logic        flush_4r;
  logic        nan_4r;

  always_ff @(posedge i_clk) begin
    coarse_r <= EXP_COARSE[y_r[31:25]];
    fine_r   <= EXP_FINE[y_r[24:18]];
    lin_r    <= y_r[17:0] * LN2;
    whole_r  <= y_r[39:32];
    flush_4r <= flush_3r;
    nan_4r   <= nan_3r;
  end

  // Stage 5: coarse times fine, partial products
  logic [49:0] table_high_r;
  logic [48:0] table_low_r;
  logic [25:0] lin_keep_r;
  logic [ 7:0] whole_5r;
  logic        flush_5r;
  logic        nan_5r;

  always_ff @(posedge i_clk) begin
    table_high_r <= coarse_r * fine_r[32:16];
    table_low_r  <= coarse_r * fine_r[15:0];
    lin_keep_r   <= lin_r[49:24];
    whole_5r     <= whole_r;
    flush_5r     <= flush_4r;
    nan_5r       <= nan_4r;
  end

  // Stage 6: product in Q1.32
  // verilator lint_off UNUSEDSIGNAL
  // Only the product in Q1.32 is kept
  logic [65:0] table_full;
  // verilator lint_on UNUSEDSIGNAL
  logic [32:0] table_r;
  logic [25:0] lin_6r;
  logic [ 7:0] whole_6r;
  logic        flush_6r;
  logic        nan_6r;

  assign table_full = {table_high_r, 16'b0} + 66'(table_low_r);

  always_ff @(posedge i_clk) begin
    table_r  <= table_full[64:32];
    lin_6r   <= lin_keep_r;
    whole_6r <= whole_5r;
    flush_6r <= flush_5r;
    nan_6r   <= nan_5r;
  end

  // Stage 7: correction partial products, 2^-r is about 1 - r ln2
  logic [45:0] corr_high_r;
  logic [45:0] corr_low_r;
  logic [32:0] table_7r;
  logic [ 7:0] whole_7r;
  logic        flush_7r;
  logic        nan_7r;

  always_ff @(posedge i_clk) begin
    corr_high_r <= table_r[32:16] * {3'b000, lin_6r};
    corr_low_r  <= table_r[15:0] * {4'b0000, lin_6r};
    table_7r    <= table_r;
    whole_7r    <= whole_6r;
    flush_7r    <= flush_6r;
    nan_7r      <= nan_6r;
  end

  // Stage 8: sum the correction
  // verilator lint_off UNUSEDSIGNAL
  // Only the correction in Q1.32 is kept
  logic [61:0] corr_full;
  // verilator lint_on UNUSEDSIGNAL
  logic [21:0] corr_r;
  logic [32:0] table_8r;
  logic [ 7:0] whole_8r;
  logic        flush_8r;
  logic        nan_8r;

  assign corr_full = {corr_high_r, 16'b0} + 62'(corr_low_r);

  always_ff @(posedge i_clk) begin
    corr_r   <= corr_full[61:40];
    table_8r <= table_7r;
    whole_8r <= whole_7r;
    flush_8r <= flush_7r;
    nan_8r   <= nan_7r;
  end

  // Stage 9: apply the correction
  logic [32:0] frac_r;
  logic [ 7:0] whole_9r;
  logic        flush_9r;
  logic        nan_9r;

  always_ff @(posedge i_clk) begin
    frac_r   <= table_8r - 33'(corr_r);
    whole_9r <= whole_8r;
    flush_9r <= flush_8r;
    nan_9r   <= nan_8r;
  end

  // Stage 10: round, scale by 2^-whole
  fp32_t result;

  always_comb begin
    if (nan_9r) result = FP_QNAN;
    else if (flush_9r) result = FP_ZERO;
    else result = fp_round_q32(frac_r, -$signed({2'b00, whole_9r}));
  end

  always_ff @(posedge i_clk) begin
    o_p <= result;
  end

endmodule
