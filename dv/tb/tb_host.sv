// Tychy-PTA host script

// verilator coverage_off
module tb_host #(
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
  output logic [3:0]          o_watch_kind,
  output logic [MEM_ADDR_W-1:0] o_watch_address,
  output int unsigned         o_watch_threshold,
  output int unsigned         o_watch_after,
  input  logic                i_watch_fire,
  input  int unsigned         i_watch_fills,
  input  int unsigned         i_watch_records,
  input  int unsigned         i_watch_stall,
  input  int unsigned         i_watch_status_writes
);

  localparam int unsigned RESPONSE_TIMEOUT = 4096;
  localparam int unsigned MAX_GAP = 3;
  localparam logic [ADDR_W-1:0] RING_HEAD_ADDR = ADDR_W'(12'h02C);

  string       script[$];
  int          script_line[$];
  bit          just_reset;
  int unsigned reset_cycles = 8;
  longint unsigned rng;

  // Register port
  logic reg_access;

  tb_axil_host #(
    .ADDR_W          (ADDR_W),
    .DATA_W          (DATA_W),
    .RESPONSE_TIMEOUT(RESPONSE_TIMEOUT),
    .RNG_SALT        (64'd4)
  ) u_axil (
    .i_clk        (i_clk),
    .i_rst_n      (o_rst_n),
    .i_cycle      (tb_pkg::cycle),
    .o_awvalid    (o_awvalid),
    .i_awready    (i_awready),
    .o_awaddr     (o_awaddr),
    .o_awprot     (o_awprot),
    .o_wvalid     (o_wvalid),
    .i_wready     (i_wready),
    .o_wdata      (o_wdata),
    .o_wstrb      (o_wstrb),
    .i_bvalid     (i_bvalid),
    .o_bready     (o_bready),
    .i_bresp      (i_bresp),
    .o_arvalid    (o_arvalid),
    .i_arready    (i_arready),
    .o_araddr     (o_araddr),
    .o_arprot     (o_arprot),
    .i_rvalid     (i_rvalid),
    .o_rready     (o_rready),
    .i_rdata      (i_rdata),
    .i_rresp      (i_rresp),
    .o_write_taken(),
    .o_b_first    (),
    .o_read_taken (),
    .o_access_open(reg_access)
  );

  initial begin
    o_rst_n = 1'b0;
    o_watch_kind = '0;
    o_watch_address = '0;
    o_watch_threshold = 0;
    o_watch_after = 0;
  end

  function automatic longint unsigned num(string text);
    longint unsigned value;
    void'(tb_text_pkg::parse_num(text, value));
    return value;
  endfunction

  function automatic logic [3:0] watch_kind(string name);
    case (name)
      "fills":        return 4'd1;
      "write_stall":  return 4'd2;
      "status_write": return 4'd3;
      "job_first":    return 4'd4;
      "ar":           return 4'd5;
      "r_mid":        return 4'd6;
      "aw":           return 4'd7;
      "w_mid":        return 4'd8;
      "b":            return 4'd9;
      default:        return 4'd0;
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
      "wait_records": args = 2;
      "idle":       args = 1;
      "mem_load":   begin args = 1; text_word = 1; end
      "mem_error":  begin args = 3; text_word = 3; end
      "reset":      args = 1;
      "reset_on":   begin args = 5; text_word = 1; end
      "reset_pick": begin args = 4; text_word = 1; end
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
      if (!tb_text_pkg::parse_num(words[i], value)) return $sformatf("bad number '%s'", words[i]);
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
    if (words[0] == "reset_pick" && words[1] != "reg" && watch_kind(words[1]) < 4) begin
      return $sformatf("unknown reset point '%s'", words[1]);
    end
    if (words[0] == "reset_pick" && num(words[3]) < 2) return "reset_pick needs two reset cycles";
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
      tb_text_pkg::split_words(line, words);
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
    if (!just_reset) repeat (tb_rand_pkg::rand_range(rng, 0, MAX_GAP)) @(posedge i_clk);
  endtask

  // One register write of a whole word
  task automatic lite_write(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data,
                            output logic [1:0] resp);
    longint unsigned hs_cycle;
    longint unsigned b_cycle;
    bit aborted;
    string problem;
    u_axil.write(addr, data, '1, resp, hs_cycle, b_cycle, aborted, problem);
    if (problem != "") tb_pkg::fail(problem);
    just_reset = 1'b0;
  endtask

  task automatic lite_read(logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                           output logic [1:0] resp);
    longint unsigned ar_cycle;
    bit aborted;
    string problem;
    u_axil.read(addr, data, resp, ar_cycle, aborted, problem);
    if (problem != "") tb_pkg::fail(problem);
    just_reset = 1'b0;
  endtask

  // Hold reset for a number of cycles and return in its last one, so that
  // the next command drives its request in the first cycle after reset.
  task automatic apply_reset(int unsigned cycles);
    o_rst_n <= 1'b0;
    u_axil.reset_begin();
    repeat (cycles) @(posedge i_clk);
    o_rst_n <= 1'b1;
    just_reset = 1'b1;
    u_axil.reset_end();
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

  // Reset at a point of the running job, no earlier than a delay drawn from the
  // seed. RING_HEAD is polled meanwhile, so the reset can meet a register access
  // in flight, which then ends as aborted. The point must come before the job's
  // status write is presented, because the reset rule is checked against a job
  // that has no status.
  task automatic reset_pick(string kind, int unsigned delay_max, int unsigned cycles,
                            longint unsigned limit);
    longint unsigned start;
    int unsigned delay;
    int unsigned status_start;
    bit fired;
    delay = kind == "job_first" ? 0 : tb_rand_pkg::rand_range(rng, 0, delay_max);
    start = tb_pkg::cycle;
    status_start = i_watch_status_writes;
    fired = 1'b0;
    just_reset = 1'b0;
    u_axil.leave_first_cycle();
    o_watch_kind <= watch_kind(kind);
    o_watch_after <= 0;
    tb_pkg::log_line($sformatf("RESET pick %s from cycle %0d after %0d cycles", kind, start,
                               delay));
    fork
      begin
        logic [DATA_W-1:0] data;
        logic [1:0] resp;
        longint unsigned ar_cycle;
        bit aborted;
        string problem;
        while (!fired && !tb_pkg::failed) begin
          u_axil.read(RING_HEAD_ADDR, data, resp, ar_cycle, aborted, problem);
          if (problem != "") tb_pkg::fail(problem);
          if (!aborted && resp !== 2'b00) tb_pkg::fail("reset_pick: RING_HEAD read not OKAY");
        end
      end
      begin
        bit reg_busy;
        forever begin
          @(negedge i_clk);
          reg_busy = reg_access;
          if (i_watch_status_writes != status_start) begin
            tb_pkg::fail($sformatf("reset_pick %s: the job wrote its status before the point",
                                   kind));
            break;
          end
          if (tb_pkg::cycle - start >= delay && (kind == "reg" ? reg_busy : i_watch_fire)) break;
          if (tb_pkg::cycle - start > limit) begin
            tb_pkg::fail($sformatf("reset_pick %s: point not reached in %0d cycles", kind,
                                   limit));
            break;
          end
        end
        tb_pkg::log_line($sformatf("RESET %s cycle %0d register access %0d fills %0d records %0d",
                                   kind, tb_pkg::cycle, reg_busy, i_watch_fills,
                                   i_watch_records));
        fired = 1'b1;
        o_watch_kind <= '0;
        apply_reset(cycles);
      end
    join
  endtask

  // A register write and a read presented together in the first cycle after
  // reset, with the order checks of the register port
  task automatic write_and_read(logic [ADDR_W-1:0] waddr, logic [DATA_W-1:0] wdata,
                                logic [ADDR_W-1:0] raddr, string where,
                                output logic [1:0] wresp, output logic [DATA_W-1:0] rdata,
                                output logic [1:0] rresp);
    longint unsigned hs_cycle;
    longint unsigned b_rise;
    longint unsigned ar_cycle;
    longint unsigned probe_b_delay;
    bit write_done;
    bit read_done;
    bit aborted;
    string problems[$];
    if (!just_reset) tb_pkg::fail($sformatf("%s: not in the first cycle after reset", where));
    u_axil.write_beside_read(waddr, wdata, raddr, wresp, hs_cycle, b_rise, write_done, rdata,
                             rresp, ar_cycle, read_done, probe_b_delay, aborted, problems);
    just_reset = 1'b0;
    foreach (problems[i]) tb_pkg::fail($sformatf("%s: %s", where, problems[i]));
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
        if (resp !== 2'b00) begin
          tb_pkg::fail($sformatf("%s: response %s", where, u_axil.resp_name(resp)));
        end
      end
      "write_resp": begin
        gap();
        lite_write(ADDR_W'(num(words[1])), DATA_W'(num(words[2])), resp);
        if (resp !== 2'(num(words[3]))) begin
          tb_pkg::fail($sformatf("%s: response %s, expected %s", where, u_axil.resp_name(resp),
                                 u_axil.resp_name(2'(num(words[3])))));
        end
      end
      "read": begin
        logic [DATA_W-1:0] expect_value;
        logic [DATA_W-1:0] mask;
        expect_value = DATA_W'(num(words[2]));
        mask = DATA_W'(num(words[3]));
        gap();
        lite_read(ADDR_W'(num(words[1])), data, resp);
        if (resp !== 2'b00) begin
          tb_pkg::fail($sformatf("%s: response %s", where, u_axil.resp_name(resp)));
        end
        if ((data & mask) !== (expect_value & mask)) begin
          tb_pkg::fail($sformatf("%s: read 0x%08h, expected 0x%08h under mask 0x%08h", where,
                                 data, expect_value, mask));
        end
      end
      "read_resp": begin
        gap();
        lite_read(ADDR_W'(num(words[1])), data, resp);
        if (resp !== 2'(num(words[2]))) begin
          tb_pkg::fail($sformatf("%s: response %s, expected %s", where, u_axil.resp_name(resp),
                                 u_axil.resp_name(2'(num(words[2])))));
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
            tb_pkg::fail($sformatf("%s: response %s", where, u_axil.resp_name(resp)));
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
        u_axil.leave_first_cycle();
        while (i_irq !== level) begin
          @(posedge i_clk);
          waited++;
          if (waited > limit) begin
            tb_pkg::fail($sformatf("%s: interrupt not %0d after %0d cycles", where, level, limit));
            break;
          end
        end
      end
      "wait_records": begin
        longint unsigned limit;
        longint unsigned waited;
        limit = num(words[2]);
        waited = 0;
        just_reset = 1'b0;
        u_axil.leave_first_cycle();
        while (i_watch_records < int'(num(words[1]))) begin
          @(posedge i_clk);
          waited++;
          if (waited > limit) begin
            tb_pkg::fail($sformatf("%s: fewer than %0d records open after %0d cycles", where,
                                   num(words[1]), limit));
            break;
          end
        end
        tb_pkg::log_line($sformatf("RECORDS open %0d cycle %0d", i_watch_records, tb_pkg::cycle));
      end
      "idle": begin
        just_reset = 1'b0;
        u_axil.leave_first_cycle();
        repeat (int'(num(words[1]))) @(posedge i_clk);
      end
      "mem_load": tb_pkg::mem_load({tb_pkg::case_dir, "/", words[1]});
      "mem_error": begin
        void'(tb_pkg::set_error(num(words[1]), num(words[2]), words[3]));
      end
      "reset": apply_reset(int'(num(words[1])));
      "reset_on": reset_on(words[1], num(words[2]), int'(num(words[3])), int'(num(words[4])),
                           num(words[5]));
      "reset_pick": reset_pick(words[1], int'(num(words[2])), int'(num(words[3])),
                               num(words[4]));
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
          tb_pkg::fail($sformatf("%s: write response %s", where, u_axil.resp_name(resp)));
        end
        if (rresp !== 2'b00) begin
          tb_pkg::fail($sformatf("%s: read response %s", where, u_axil.resp_name(rresp)));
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
        if (resp !== 2'b00) begin
          tb_pkg::fail($sformatf("%s: response %s", where, u_axil.resp_name(resp)));
        end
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
      rng = tb_rand_pkg::rng_init(64'd3);
      void'($value$plusargs("reset_cycles=%d", reset_cycles));
      if (reset_cycles == 0) reset_cycles = 1;
      tb_pkg::mem_load({dir, "/mem.hex"});
      load_script({dir, "/host.txt"});

      @(posedge i_clk);
      apply_reset(reset_cycles);
      foreach (script[i]) begin
        tb_text_pkg::split_words(script[i], words);
        $display("HOST %0d: %s", tb_pkg::cycle, words[0]);
        run_command(words, script_line[i]);
        if (tb_pkg::failed || tb_pkg::done) break;
      end
      if (!tb_pkg::failed && !tb_pkg::done) tb_pkg::fail("host script has no end command");
    end
  end

endmodule
