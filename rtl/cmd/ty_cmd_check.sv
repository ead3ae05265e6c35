// Descriptor validation

module ty_cmd_check
  import ty_pta_pkg::*;
#(
  parameter bit BIAS_EN = 1'b1,
  parameter bit RADIUS_EN = 1'b1,
  localparam int unsigned CHECK_WORDS = DW_STATUS
) (
  // Only the fields that validation reads are used
  // verilator lint_off UNUSEDSIGNAL
  input  logic [CHECK_WORDS-1:0][31:0] i_desc,
  // verilator lint_on UNUSEDSIGNAL
  output logic                         o_bad
);

  // Exponent limits for a magnitude in [2^-100, 2^101)
  localparam logic [7:0] SCALE_EXP_MIN = 8'd27;
  localparam logic [7:0] SCALE_EXP_MAX = 8'd227;
  localparam int unsigned C_LOG2_MIN = 2;
  localparam int unsigned C_LOG2_MAX = 6;
  localparam int unsigned HEAD_W_LOG2_MIN = 2;
  localparam logic [1:0] K_CODE_BAD = 2'd3;

  logic [3:0] opcode;
  logic       is_build;
  logic       is_attn;
  logic       bias_on;
  logic       radius_on;
  logic [1:0] k_code;
  logic [2:0] c_log2;
  logic [1:0] h_log2;
  logic       build_bad;
  logic       shape_bad;
  logic       align_bad;
  logic       scale_bad;

  function automatic logic scale_in_range(logic [7:0] exponent);
    return exponent >= SCALE_EXP_MIN && exponent <= SCALE_EXP_MAX;
  endfunction

  assign opcode = i_desc[DW_CTRL][DW0_OPCODE_LSB+:4];
  assign is_build = (opcode == OP_BUILD);
  assign is_attn = (opcode == OP_ATTN);
  assign bias_on = i_desc[DW_CTRL][DW0_BIAS];
  assign radius_on = i_desc[DW_CTRL][DW0_RADIUS];
  assign k_code = i_desc[DW_CTRL][DW0_K_LSB+:2];
  assign c_log2 = i_desc[DW_CTRL][DW0_C_LSB+:3];
  assign h_log2 = i_desc[DW_CTRL][DW0_H_LSB+:2];

  // Build array alignment
  assign build_bad = (i_desc[DW_SRC][4:0] != '0) || (i_desc[DW_AUX][4:0] != '0) ||
                     (i_desc[DW_COORD][5:0] != '0);

  // Attention shape and build options
  assign shape_bad = (k_code == K_CODE_BAD) ||
                     (c_log2 < 3'(C_LOG2_MIN)) || (c_log2 > 3'(C_LOG2_MAX)) ||
                     ({2'b0, h_log2} + 4'(HEAD_W_LOG2_MIN) > {1'b0, c_log2}) ||
                     (bias_on && !BIAS_EN) || (radius_on && !RADIUS_EN);

  // Attention alignment
  assign align_bad = (i_desc[DW_SRC][4:0] != '0) || (i_desc[DW_AUX][5:0] != '0) ||
                     (i_desc[DW_COORD][5:0] != '0) || (i_desc[DW_KV][9:0] != '0) ||
                     (i_desc[DW_OUT][7:0] != '0) || (bias_on && i_desc[DW_BIAS][9:0] != '0);

  // Scales of the heads in use, and the output scale
  always_comb begin
    scale_bad = !scale_in_range(i_desc[DW_OUT_SCALE][30:23]);
    for (int head = 0; head < MAX_H; head++) begin
      if (head < (1 << h_log2)) begin
        if (!scale_in_range(i_desc[DW_HEAD_SCALE+head][30:23]) || i_desc[DW_HEAD_SCALE+head][31])
          scale_bad = 1'b1;
      end
    end
  end

  assign o_bad = !(is_build || is_attn) || (is_build && build_bad) ||
                 (is_attn && (shape_bad || align_bad || scale_bad));

endmodule
