// AXI4-Lite host model

// verilator coverage_off
module tb_axil_host #(
  parameter int unsigned ADDR_W = 12,
  parameter int unsigned DATA_W = 32,
  parameter int unsigned MEM_ADDR_W = 40
) (
  input  logic                i_clk,
  output logic                o_rst_n,

  output logic                o_awvalid,
  input  logic                i_awready,
  output logic [ADDR_W-1:0]   o_awaddr,
  output logic [2:0]          o_awprot,
  output logic                o_wvalid,
  input  logic                i_wready,
  output logic [DATA_W-1:0]   o_wdata,
  output logic [DATA_W/8-1:0] o_wstrb,
  input  logic                i_bvalid,
  output logic                o_bready,
  input  logic [1:0]          i_bresp,
  output logic                o_arvalid,
  input  logic                i_arready,
  output logic [ADDR_W-1:0]   o_araddr,
  output logic [2:0]          o_arprot,
  input  logic                i_rvalid,
  output logic                o_rready,
  input  logic [DATA_W-1:0]   i_rdata,
  input  logic [1:0]          i_rresp,

  input  logic                i_irq,

  // Reset trigger
  output logic [1:0]          o_watch_kind,
  output logic [MEM_ADDR_W-1:0] o_watch_address,
  output int unsigned         o_watch_threshold,
  output int unsigned         o_watch_after,
  input  logic                i_watch_fire,
  input  int unsigned         i_watch_fills,
  input  int unsigned         i_watch_records,
  input  int unsigned         i_watch_stall
);

  localparam int unsigned RESPONSE_TIMEOUT = 4096;
  localparam int unsigned MAX_GAP = 3;

  string       script[$];
  int          script_line[$];
  bit          just_reset;
  int unsigned reset_cycles = 8;
  longint unsigned rng;

  initial begin
    o_rst_n = 1'b0;
    o_awvalid = 1'b0;
    o_awaddr = '0;
    o_awprot = '0;
    o_wvalid = 1'b0;
    o_wdata = '0;
    o_wstrb = '0;
    o_bready = 1'b0;
    o_arvalid = 1'b0;
    o_araddr = '0;
    o_arprot = '0;
    o_rready = 1'b0;
    o_watch_kind = '0;
    o_watch_address = '0;
    o_watch_threshold = 0;
    o_watch_after = 0;
  end

  function automatic string resp_name(logic [1:0] resp);
    case (resp)
      2'b00: return "OKAY";
      2'b01: return "EXOKAY";
      2'b10: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  function automatic longint unsigned num(string text);
    longint unsigned value;
    void'(tb_pkg::parse_num(text, value));
    return value;
  endfunction

  function automatic logic [1:0] watch_kind(string name);
    case (name)
      "fills":        return 2'd1;
      "write_stall":  return 2'd2;
      "status_write": return 2'd3;
      default:        return 2'd0;
    endcase
  endfunction

  // Check one script line: known command, word count and number ranges
  function automatic string check_line(string words[$]);
    int args;
    int text_word;
    int addr_word;
    int resp_word;
    int data_first;
    int data_last;
    text_word = 0;
    addr_word = 0;
    resp_word = 0;
    data_first = 0;
    data_last = -1;
    case (words[0])
      "write":      begin args = 2; addr_word = 1; data_first = 2; data_last = 2; end
      "write_resp": begin args = 3; addr_word = 1; data_first = 2; data_last = 2; resp_word = 3; end
      "read":       begin args = 3; addr_word = 1; data_first = 2; data_last = 3; end
      "read_resp":  begin args = 2; addr_word = 1; resp_word = 2; end
      "poll":       begin args = 4; addr_word = 1; data_first = 2; data_last = 3; end
      "wait_irq":   args = 2;
      "idle":       args = 1;
      "mem_load":   begin args = 1; text_word = 1; end
      "mem_error":  begin args = 3; text_word = 3; end
      "reset":      args = 1;
      "reset_on":   begin args = 5; text_word = 1; end
      "rw_first":   begin args = 5; addr_word = 1; data_first = 2; data_last = 2; end
      "mem_hold":   begin args = 4; text_word = 1; end
      "dump":       begin args = 3; text_word = 3; end
      "mark":       begin args = 1; text_word = 1; end
      "stat":       begin args = 2; text_word = 1; addr_word = 2; end
      "end":        args = 0;
      default: return $sformatf("unknown command '%s'", words[0]);
    endcase
    if (words.size() != args + 1) return $sformatf("'%s' takes %0d arguments", words[0], args);
    for (int i = 1; i <= args; i++) begin
      longint unsigned value;
      if (i == text_word) continue;
      if (!tb_pkg::parse_num(words[i], value)) return $sformatf("bad number '%s'", words[i]);
    end
    if (addr_word != 0 && num(words[addr_word]) >= (64'd1 << ADDR_W)) begin
      return "register address out of range";
    end
    if (resp_word != 0 && num(words[resp_word]) > 3) return "response is 0 to 3";
    for (int i = data_first; i <= data_last; i++) begin
      if (num(words[i]) >> DATA_W != 0) return $sformatf("'%s' is wider than a register", words[i]);
    end
    if (words[0] == "mem_error" && words[3] != "r" && words[3] != "w" && words[3] != "rw"
        && words[3] != "none") begin
      return $sformatf("bad error kind '%s'", words[3]);
    end
    if (words[0] == "reset" && num(words[1]) == 0) return "reset needs at least one cycle";
    if (words[0] == "reset_on" && watch_kind(words[1]) == 0) begin
      return $sformatf("unknown reset condition '%s'", words[1]);
    end
    if (words[0] == "reset_on" && num(words[4]) == 0) return "reset needs at least one cycle";
    if (words[0] == "rw_first" && (num(words[3]) >= (64'd1 << ADDR_W)
                                   || num(words[4]) >> DATA_W != 0
                                   || num(words[5]) >> DATA_W != 0)) begin
      return "rw_first read address or value out of range";
    end
    if (words[0] == "mem_hold" && words[1] != "w" && words[1] != "aw" && words[1] != "both") begin
      return $sformatf("bad hold channels '%s'", words[1]);
    end
    if (words[0] == "wait_irq" && num(words[1]) > 1) return "interrupt level is 0 or 1";
    return "";
  endfunction

  // Read and check the whole script before the run starts
  function automatic void load_script(string path);
    int fd;
    string line;
    string words[$];
    string problem;
    int line_no;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_pkg::fail($sformatf("cannot read host script %s", path));
      return;
    end
    line_no = 0;
    while ($fgets(line, fd) != 0) begin
      line_no++;
      tb_pkg::split_words(line, words);
      if (words.size() == 0) continue;
      problem = check_line(words);
      if (problem != "") begin
        $fclose(fd);
        tb_pkg::fail($sformatf("%s line %0d: %s", path, line_no, problem));
        return;
      end
      script.push_back(line);
      script_line.push_back(line_no);
    end
    $fclose(fd);
    $display("HOST script %s, %0d commands", path, script.size());
  endfunction

  // Wait a few random cycles, except in the first cycle after reset
  task automatic gap();
    if (!just_reset) repeat (tb_pkg::rand_range(rng, 0, MAX_GAP)) @(posedge i_clk);
  endtask

  // One register write; AW and W go together or either one first
  task automatic lite_write(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data,
                            output logic [1:0] resp);
    int unsigned order;
    bit aw_done;
    bit w_done;
    int unsigned waited;
    order = tb_pkg::rand_range(rng, 0, 2);
    o_awaddr <= addr;
    o_awprot <= '0;
    o_wdata <= data;
    o_wstrb <= '1;
    o_awvalid <= order != 2;
    o_wvalid <= order != 1;
    o_bready <= tb_pkg::chance(rng, 70);
    aw_done = 1'b0;
    w_done = 1'b0;
    waited = 0;
    forever begin
      @(posedge i_clk);
      waited++;
      if (waited == 1 && just_reset && !(o_awvalid && i_awready) && !(o_wvalid && i_wready)) begin
        tb_pkg::fail("register port: write not taken in the first cycle after reset");
      end
      if (o_bready && i_bvalid) begin
        if (!aw_done || !w_done) tb_pkg::fail("register port: B before AW and W were taken");
        resp = i_bresp;
        o_bready <= 1'b0;
        break;
      end
      if (o_awvalid && i_awready) begin
        aw_done = 1'b1;
        o_awvalid <= 1'b0;
        if (!w_done && !o_wvalid) o_wvalid <= 1'b1;
      end
      if (o_wvalid && i_wready) begin
        w_done = 1'b1;
        o_wvalid <= 1'b0;
        if (!aw_done && !o_awvalid) o_awvalid <= 1'b1;
      end
      o_bready <= tb_pkg::chance(rng, 70);
      if (waited > RESPONSE_TIMEOUT) begin
        tb_pkg::fail($sformatf("register port: write of 0x%03h got no response", addr));
        break;
      end
    end
    just_reset = 1'b0;
  endtask

  task automatic lite_read(logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                           output logic [1:0] resp);
    bit ar_done;
    int unsigned waited;
    o_araddr <= addr;
    o_arprot <= '0;
    o_arvalid <= 1'b1;
    o_rready <= tb_pkg::chance(rng, 70);
    ar_done = 1'b0;
    waited = 0;
    forever begin
      @(posedge i_clk);
      waited++;
      if (waited == 1 && just_reset && !i_arready) begin
        tb_pkg::fail("register port: read not taken in the first cycle after reset");
      end
      if (o_rready && i_rvalid) begin
        if (!ar_done) tb_pkg::fail("register port: R before AR was taken");
        data = i_rdata;
        resp = i_rresp;
        o_rready <= 1'b0;
        if (o_arvalid) o_arvalid <= 1'b0;
        break;
      end
      if (o_arvalid && i_arready) begin
        ar_done = 1'b1;
        o_arvalid <= 1'b0;
      end
      o_rready <= tb_pkg::chance(rng, 70);
      if (waited > RESPONSE_TIMEOUT) begin
        tb_pkg::fail($sformatf("register port: read of 0x%03h got no response", addr));
        break;
      end
    end
    just_reset = 1'b0;
  endtask

  // Hold reset for a number of cycles and return in its last one, so that
  // the next command drives its request in the first cycle after reset.
  task automatic apply_reset(int unsigned cycles);
    o_rst_n <= 1'b0;
    o_awvalid <= 1'b0;
    o_wvalid <= 1'b0;
    o_bready <= 1'b0;
    o_arvalid <= 1'b0;
    o_rready <= 1'b0;
    repeat (cycles) @(posedge i_clk);
    o_rst_n <= 1'b1;
    just_reset = 1'b1;
  endtask

  // Wait for a condition at the memory port, then reset in the cycle it holds.
  // Reset is driven at the falling edge, so that it is already low in that
  // cycle and the block samples it at the next rising edge.
  task automatic reset_on(string kind, longint unsigned argument, int unsigned after,
                          int unsigned cycles, longint unsigned limit);
    longint unsigned start;
    start = tb_pkg::cycle;
    o_watch_kind <= watch_kind(kind);
    o_watch_address <= MEM_ADDR_W'(argument);
    o_watch_threshold <= int'(argument);
    o_watch_after <= after;
    forever begin
      @(negedge i_clk);
      if (i_watch_fire) break;
      if (tb_pkg::cycle - start > limit) begin
        tb_pkg::fail($sformatf("reset_on %s: condition not reached in %0d cycles", kind, limit));
        return;
      end
    end
    tb_pkg::log_line($sformatf("RESET %s cycle %0d fills %0d records %0d stall %0d", kind,
                               tb_pkg::cycle, i_watch_fills, i_watch_records, i_watch_stall));
    o_watch_kind <= '0;
    apply_reset(cycles);
  endtask

  // A register write and a read presented together in the first cycle after
  // reset. The write must be taken in that cycle and the read after it.
  task automatic write_and_read(logic [ADDR_W-1:0] waddr, logic [DATA_W-1:0] wdata,
                                logic [ADDR_W-1:0] raddr, string where,
                                output logic [1:0] wresp, output logic [DATA_W-1:0] rdata,
                                output logic [1:0] rresp);
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit b_done;
    bit r_done;
    int unsigned waited;
    if (!just_reset) tb_pkg::fail($sformatf("%s: not in the first cycle after reset", where));
    o_awaddr <= waddr;
    o_awprot <= '0;
    o_wdata <= wdata;
    o_wstrb <= '1;
    o_araddr <= raddr;
    o_arprot <= '0;
    o_awvalid <= 1'b1;
    o_wvalid <= 1'b1;
    o_arvalid <= 1'b1;
    o_bready <= 1'b1;
    o_rready <= 1'b1;
    {aw_done, w_done, ar_done, b_done, r_done} = '0;
    waited = 0;
    while (!(b_done && r_done)) begin
      @(posedge i_clk);
      waited++;
      if (waited == 1 && !(o_awvalid && i_awready && o_wvalid && i_wready)) begin
        tb_pkg::fail($sformatf("%s: write not taken in the first cycle after reset", where));
      end
      if (o_arvalid && i_arready) begin
        if (!(aw_done && w_done)) tb_pkg::fail($sformatf("%s: read taken before the write", where));
        ar_done = 1'b1;
        o_arvalid <= 1'b0;
      end
      if (o_awvalid && i_awready) begin
        aw_done = 1'b1;
        o_awvalid <= 1'b0;
      end
      if (o_wvalid && i_wready) begin
        w_done = 1'b1;
        o_wvalid <= 1'b0;
      end
      if (o_bready && i_bvalid) begin
        b_done = 1'b1;
        wresp = i_bresp;
        o_bready <= 1'b0;
      end
      if (o_rready && i_rvalid) begin
        r_done = 1'b1;
        rdata = i_rdata;
        rresp = i_rresp;
        o_rready <= 1'b0;
      end
      if (waited > RESPONSE_TIMEOUT) begin
        tb_pkg::fail($sformatf("%s: no response after %0d cycles", where, waited));
        break;
      end
    end
    just_reset = 1'b0;
  endtask

  task automatic run_command(string words[$], int line_no);
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    string where;
    where = $sformatf("host line %0d (%s)", line_no, words[0]);
    case (words[0])
      "write": begin
        gap();
        lite_write(ADDR_W'(num(words[1])), DATA_W'(num(words[2])), resp);
        if (resp !== 2'b00) tb_pkg::fail($sformatf("%s: response %s", where, resp_name(resp)));
      end
      "write_resp": begin
        gap();
        lite_write(ADDR_W'(num(words[1])), DATA_W'(num(words[2])), resp);
        if (resp !== 2'(num(words[3]))) begin
          tb_pkg::fail($sformatf("%s: response %s, expected %s", where, resp_name(resp),
                                 resp_name(2'(num(words[3])))));
        end
      end
      "read": begin
        logic [DATA_W-1:0] expect_value;
        logic [DATA_W-1:0] mask;
        expect_value = DATA_W'(num(words[2]));
        mask = DATA_W'(num(words[3]));
        gap();
        lite_read(ADDR_W'(num(words[1])), data, resp);
        if (resp !== 2'b00) tb_pkg::fail($sformatf("%s: response %s", where, resp_name(resp)));
        if ((data & mask) !== (expect_value & mask)) begin
          tb_pkg::fail($sformatf("%s: read 0x%08h, expected 0x%08h under mask 0x%08h", where,
                                 data, expect_value, mask));
        end
      end
      "read_resp": begin
        gap();
        lite_read(ADDR_W'(num(words[1])), data, resp);
        if (resp !== 2'(num(words[2]))) begin
          tb_pkg::fail($sformatf("%s: response %s, expected %s", where, resp_name(resp),
                                 resp_name(2'(num(words[2])))));
        end
      end
      "poll": begin
        logic [DATA_W-1:0] mask;
        logic [DATA_W-1:0] value;
        longint unsigned limit;
        longint unsigned start;
        mask = DATA_W'(num(words[2]));
        value = DATA_W'(num(words[3]));
        limit = num(words[4]);
        start = tb_pkg::cycle;
        forever begin
          gap();
          lite_read(ADDR_W'(num(words[1])), data, resp);
          if (resp !== 2'b00) begin
            tb_pkg::fail($sformatf("%s: response %s", where, resp_name(resp)));
            break;
          end
          if ((data & mask) === value) break;
          if (tb_pkg::cycle - start > limit) begin
            tb_pkg::fail($sformatf("%s: 0x%03h still 0x%08h after %0d cycles", where,
                                   num(words[1]), data, limit));
            break;
          end
        end
      end
      "wait_irq": begin
        logic level;
        longint unsigned limit;
        longint unsigned waited;
        level = 1'(num(words[1]));
        limit = num(words[2]);
        waited = 0;
        just_reset = 1'b0;
        while (i_irq !== level) begin
          @(posedge i_clk);
          waited++;
          if (waited > limit) begin
            tb_pkg::fail($sformatf("%s: interrupt not %0d after %0d cycles", where, level, limit));
            break;
          end
        end
      end
      "idle": begin
        just_reset = 1'b0;
        repeat (int'(num(words[1]))) @(posedge i_clk);
      end
      "mem_load": tb_pkg::mem_load({tb_pkg::case_dir, "/", words[1]});
      "mem_error": begin
        void'(tb_pkg::set_error(num(words[1]), num(words[2]), words[3]));
      end
      "reset": apply_reset(int'(num(words[1])));
      "reset_on": reset_on(words[1], num(words[2]), int'(num(words[3])), int'(num(words[4])),
                           num(words[5]));
      "rw_first": begin
        logic [DATA_W-1:0] rdata;
        logic [1:0] rresp;
        logic [DATA_W-1:0] expect_value;
        logic [DATA_W-1:0] mask;
        expect_value = DATA_W'(num(words[4]));
        mask = DATA_W'(num(words[5]));
        write_and_read(ADDR_W'(num(words[1])), DATA_W'(num(words[2])), ADDR_W'(num(words[3])),
                       where, resp, rdata, rresp);
        if (resp !== 2'b00) begin
          tb_pkg::fail($sformatf("%s: write response %s", where, resp_name(resp)));
        end
        if (rresp !== 2'b00) begin
          tb_pkg::fail($sformatf("%s: read response %s", where, resp_name(rresp)));
        end
        if ((rdata & mask) !== (expect_value & mask)) begin
          tb_pkg::fail($sformatf("%s: read 0x%08h, expected 0x%08h under mask 0x%08h", where,
                                 rdata, expect_value, mask));
        end
      end
      "mem_hold": begin
        tb_pkg::hold_aw = words[1] != "w";
        tb_pkg::hold_w = words[1] != "aw";
        tb_pkg::hold_id = int'(num(words[2]));
        tb_pkg::hold_after = int'(num(words[3]));
        tb_pkg::hold_cycles = int'(num(words[4]));
        tb_pkg::hold_armed = 1'b1;
      end
      "dump": tb_pkg::mem_dump(num(words[1]), num(words[2]), {tb_pkg::case_dir, "/", words[3]});
      "mark": tb_pkg::log_line($sformatf("MARK %s %0d", words[1], tb_pkg::cycle));
      "stat": begin
        gap();
        lite_read(ADDR_W'(num(words[2])), data, resp);
        if (resp !== 2'b00) tb_pkg::fail($sformatf("%s: response %s", where, resp_name(resp)));
        tb_pkg::log_line($sformatf("STAT %s %0d", words[1], data));
      end
      "end": tb_pkg::pass();
      default: tb_pkg::fail($sformatf("%s: unknown command", where));
    endcase
  endtask

  // Run the script
  initial begin
    string dir;
    string words[$];
    if (!$value$plusargs("dir=%s", dir)) begin
      $display("SIM FAIL no +dir=CASE_DIR");
      $error("no +dir=CASE_DIR");
      $finish;
    end else begin
      tb_pkg::open_log(dir);
      rng = tb_pkg::rng_init(64'd3);
      void'($value$plusargs("reset_cycles=%d", reset_cycles));
      if (reset_cycles == 0) reset_cycles = 1;
      tb_pkg::mem_load({dir, "/mem.hex"});
      load_script({dir, "/host.txt"});

      @(posedge i_clk);
      apply_reset(reset_cycles);
      foreach (script[i]) begin
        tb_pkg::split_words(script[i], words);
        $display("HOST %0d: %s", tb_pkg::cycle, words[0]);
        run_command(words, script_line[i]);
        if (tb_pkg::failed || tb_pkg::done) break;
      end
      if (!tb_pkg::failed && !tb_pkg::done) tb_pkg::fail("host script has no end command");
    end
  end

endmodule
