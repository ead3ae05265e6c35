// FP32 conversions for testbenches

package tb_fp32_pkg;

  // Round a double to the nearest FP32 value, ties to even. Simulators
  // differ in how they treat shortreal, so only bit operations are used.
  function automatic logic [31:0] bits32(real x);
    logic [63:0] d;
    logic [52:0] mant;
    logic [52:0] kept;
    logic        round_bit;
    logic        sticky;
    logic [24:0] rounded;
    int          expo;
    int          shift;
    d    = $realtobits(x);
    expo = int'(d[62:52]) - 1023 + 127;
    if (d[62:52] == '0) return {d[63], 31'b0};
    if (d[62:52] == '1) return {d[63], 8'hff, (d[51:0] != '0), 22'b0};
    if (expo >= 255) return {d[63], 8'hff, 23'b0};
    mant  = {1'b1, d[51:0]};
    shift = (expo >= 1) ? 29 : 30 - expo;
    if (shift > 53) return {d[63], 31'b0};
    kept      = mant >> shift;
    round_bit = mant[shift-1];
    sticky    = (shift >= 2) && ((mant & ((53'd1 << (shift - 1)) - 53'd1)) != '0);
    rounded   = 25'(kept) + 25'(round_bit && (sticky || kept[0]));
    if (expo >= 1) begin
      if (rounded[24]) begin
        rounded = rounded >> 1;
        expo++;
      end
      if (expo >= 255) return {d[63], 8'hff, 23'b0};
      return {d[63], 8'(expo), rounded[22:0]};
    end
    return {d[63], 8'(rounded[23]), rounded[22:0]};
  endfunction

  function automatic real real_of(logic [31:0] b);
    real value;
    if (b[30:23] == '1) begin
      return (b[22:0] != '0) ? $bitstoreal(64'h7ff8_0000_0000_0000) :
          $bitstoreal({b[31], 11'h7ff, 52'b0});
    end
    if (b[30:23] == '0) begin
      value = real'(b[22:0]) * 1.401298464324817e-45;
      return b[31] ? -value : value;
    end
    return $bitstoreal({b[31], 11'(int'(b[30:23]) - 127 + 1023), b[22:0], 29'b0});
  endfunction

  function automatic real f32(real x);
    return real_of(bits32(x));
  endfunction

endpackage
