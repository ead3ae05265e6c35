// Testbench text parsing

// verilator coverage_off
package tb_text_pkg;

  function automatic bit is_space(byte c);
    return c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13;
  endfunction

  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return int'(c) - 48;
    if (c >= "a" && c <= "f") return int'(c) - 87;
    if (c >= "A" && c <= "F") return int'(c) - 55;
    return -1;
  endfunction

  // Split a line into words, dropping a '#' comment
  function automatic void split_words(string line, output string words[$]);
    int start;
    int stop;
    words = {};
    start = -1;
    stop = line.len();
    for (int i = 0; i < line.len(); i++) begin
      if (line.getc(i) == "#") begin
        stop = i;
        break;
      end
    end
    for (int i = 0; i <= stop; i++) begin
      if (i == stop || is_space(line.getc(i))) begin
        if (start >= 0) words.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  // Parse 0x-hex or decimal, with optional '_' separators
  function automatic bit parse_num(string text, output longint unsigned value);
    int start;
    bit hex;
    int digits;
    value = 0;
    hex = text.len() > 2 && text.getc(0) == "0" && (text.getc(1) == "x" || text.getc(1) == "X");
    start = hex ? 2 : 0;
    digits = 0;
    for (int i = start; i < text.len(); i++) begin
      byte c;
      int d;
      c = text.getc(i);
      if (c == "_") continue;
      d = hex_digit(c);
      if (d < 0 || (!hex && d > 9)) return 1'b0;
      if (hex && digits >= 16) return 1'b0;
      value = hex ? (value << 4) | longint'(d) : value * 10 + longint'(d);
      digits++;
    end
    return digits != 0;
  endfunction

  // Parse 1 to 20 hex digits without a prefix
  function automatic bit parse_hex(string text, output logic [79:0] value);
    value = '0;
    if (text.len() == 0 || text.len() > 20) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      int d;
      d = hex_digit(text.getc(i));
      if (d < 0) return 1'b0;
      value = (value << 4) | 80'(d);
    end
    return 1'b1;
  endfunction

  // Parse exactly the given number of hex digits, up to 64, without a prefix
  function automatic bit parse_hex_fixed(string text, int unsigned width,
                                         output logic [255:0] value);
    value = '0;
    if (text.len() != width) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      int d;
      d = hex_digit(text.getc(i));
      if (d < 0) return 1'b0;
      value = (value << 4) | 256'(d);
    end
    return 1'b1;
  endfunction

endpackage
