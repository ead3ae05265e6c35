// Tychy-FPS host

// verilator coverage_off
module tb_fps_host #(
  parameter int unsigned ADDR_W = 12,
  parameter int unsigned DATA_W = 32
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

  // Points at the memory port that a reset can be aimed at
  input  logic                i_port_ar,
  input  logic                i_port_r_mid,
  input  logic                i_port_aw,
  input  logic                i_port_b
);

  import tb_fps_pkg::*;
  import tb_text_pkg::*;
  import tb_rand_pkg::*;

  localparam int unsigned RESPONSE_TIMEOUT = 2000;
  localparam logic [ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [ADDR_W-1:0] REG_RES_VOXELS = 12'h050;
  localparam logic [ADDR_W-1:0] REG_COUNTERS = 12'h080;
  localparam int unsigned RESULTS = 3;
  localparam int unsigned COUNTERS = 11;
  localparam int unsigned BUSY_BIT = 0;
  localparam int unsigned PHASE_LSB = 4;
  localparam logic [1:0] OKAY = 2'b00;

  string           script[$];
  int              script_line[$];
  longint unsigned max_cycles = 64'd2_000_000;
  longint unsigned rng;
  int unsigned     reset_count;
  longint unsigned start_cycle;
  longint unsigned last_hs_cycle;
  longint unsigned reset_release;
  logic            irq_q;
  bit              irq_seen;
  longint unsigned irq_rise;
  longint          done_offset = -1;

  // Register port
  logic reg_access;

  tb_axil_host #(
    .ADDR_W          (ADDR_W),
    .DATA_W          (DATA_W),
    .RESPONSE_TIMEOUT(RESPONSE_TIMEOUT),
    .RNG_SALT        (64'd1)
  ) u_axil (
    .i_clk        (i_clk),
    .i_rst_n      (o_rst_n),
    .i_cycle      (cycle),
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
    irq_q = 1'b0;
    rng = rng_init(5);
    void'($value$plusargs("max_cycles=%d", max_cycles));
  end

  // Log every edge of the interrupt
  always @(posedge i_clk) begin
    if (!in_reset && i_irq !== irq_q) begin
      event_line($sformatf("irq %0d %0d %0d", job_index, i_irq, cycle));
      if (i_irq) begin
        irq_seen = 1'b1;
        irq_rise = cycle;
      end
    end
    irq_q <= in_reset ? 1'b0 : i_irq;
  end

  // Watchdog
  always @(posedge i_clk) begin
    if (cycle > max_cycles) fail($sformatf("watchdog: test still running after %0d cycles",
                                            max_cycles));
  end

  function automatic longint unsigned num(string text);
    longint unsigned value;
    void'(parse_num(text, value));
    return value;
  endfunction

  // Words each command takes, and which one is text
  function automatic string check_line(string words[$]);
    int args;
    int text_arg;
    text_arg = 0;
    case (words[0])
      "job":           args = 1;
      "write":         args = 3;
      "write_strb":    args = 4;
      "read":          args = 4;
      "read_at":       args = 5;
      "start":         args = 0;
      "start_ctrl":    args = 1;
      "read_reset":    args = 5;
      "wait_idle":     args = 1;
      "wait_irq":      args = 1;
      "wait_phase":    args = 2;
      "wait_cycles":   args = 1;
      "wait_rd_beats": args = 2;
      "wait_wr_beats": args = 2;
      "wait_mid_burst": args = 1;
      "dump":          args = 0;
      "reset":         args = 1;
      "reset_pick":    begin args = 4; text_arg = 1; end
      "mem_error":     begin args = 3; text_arg = 1; end
      "race_w1c":      args = 2;
      "write_read":    args = 3;
      "ref_done":      args = 0;
      "irq_level":     args = 1;
      "abort_at":      args = 1;
      "end":           args = 0;
      default: return $sformatf("unknown command '%s'", words[0]);
    endcase
    if (words.size() != args + 1) return $sformatf("'%s' takes %0d arguments", words[0], args);
    for (int i = 1; i <= args; i++) begin
      longint unsigned value;
      if (i == text_arg) continue;
      if (!parse_num(words[i], value)) return $sformatf("bad number '%s'", words[i]);
    end
    if (words[0] == "reset" && num(words[1]) < 2) return "reset needs at least two cycles";
    if (words[0] == "reset_pick"
        && !(words[1] inside {"job_first", "ar", "r_mid", "aw", "w_mid", "b", "reg"})) begin
      return $sformatf("unknown reset point '%s'", words[1]);
    end
    if (words[0] == "reset_pick" && num(words[3]) < 2) return "reset needs at least two cycles";
    if (words[0] == "mem_error" && !(words[1] inside {"rd", "wr", "rd_beat", "wr_beat"})) begin
      return "mem_error takes rd, wr, rd_beat or wr_beat";
    end
    return "";
  endfunction

  function automatic void load_script(string path);
    int fd;
    string line;
    string words[$];
    string problem;
    int line_no;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read host script %s", path));
      return;
    end
    line_no = 0;
    while ($fgets(line, fd) != 0) begin
      line_no++;
      split_words(line, words);
      if (words.size() == 0) continue;
      problem = check_line(words);
      if (problem != "") begin
        $fclose(fd);
        fail($sformatf("%s line %0d: %s", path, line_no, problem));
        return;
      end
      script.push_back(line);
      script_line.push_back(line_no);
    end
    $fclose(fd);
    log_line($sformatf("HOST script %s, %0d commands", path, script.size()));
  endfunction

  // Load the memory image: one beat a line, address and data in hex
  function automatic void load_image(string path);
    int fd;
    int got;
    longint unsigned beats;
    logic [63:0] addr;
    logic [127:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read memory image %s", path));
      return;
    end
    beats = 0;
    forever begin
      got = $fscanf(fd, "%h %h\n", addr, data);
      if (got != 2) break;
      image[addr>>4] = data;
      beats++;
    end
    $fclose(fd);
    log_line($sformatf("HOST memory image %s, %0d beats", path, beats));
  endfunction

  // Register accesses; an access cut by a reset is not logged
  task automatic reg_write(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data,
                           logic [DATA_W/8-1:0] strb, output logic [1:0] resp,
                           output longint unsigned hs_cycle, output bit aborted);
    string problem;
    longint unsigned b_cycle;
    u_axil.write(addr, data, strb, resp, hs_cycle, b_cycle, aborted, problem);
    if (problem != "") fail(problem);
    if (aborted) return;
    if (b_cycle != hs_cycle + 1) begin
      fail($sformatf("register port: bvalid of write %03h rose %0d cycles after it was taken",
                     addr, b_cycle - hs_cycle));
    end
    last_hs_cycle = hs_cycle;
    if (regs_fd != 0) begin
      $fdisplay(regs_fd, "W %0d %03h %08h %01h %0d %0d %0d", job_index, addr, data, strb, resp,
                hs_cycle, b_cycle);
    end
  endtask

  task automatic reg_read(logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                          output logic [1:0] resp, output longint unsigned ar_cycle,
                          output bit aborted);
    string problem;
    u_axil.read(addr, data, resp, ar_cycle, aborted, problem);
    if (problem != "") fail(problem);
    if (aborted) return;
    if (regs_fd != 0) begin
      $fdisplay(regs_fd, "R %0d %03h %08h %0d %0d", job_index, addr, data, resp, ar_cycle);
    end
  endtask

  // Reset for a number of cycles; return in the last one, so that the next
  // command drives its access in the first cycle after reset
  task automatic apply_reset(int unsigned cycles, bit at_negedge = 1'b0);
    longint unsigned first;
    o_rst_n <= 1'b0;
    u_axil.reset_begin();
    first = at_negedge ? cycle : cycle + 1;
    in_reset = 1'b1;
    reset_count++;
    repeat (cycles) @(posedge i_clk);
    in_reset = 1'b0;
    o_rst_n <= 1'b1;
    reset_release = cycle + 1;
    u_axil.reset_end();
    event_line($sformatf("reset %0d %0d %0d", job_index, first, cycle + 1));
    log_line($sformatf("HOST reset in cycles %0d to %0d", first, cycle));
  endtask

  // Reset at a point of the running job, no earlier than a delay drawn from the
  // seed. STATUS is polled meanwhile, so the reset can meet a register access in
  // flight. The point is looked for at the falling edge and reset is driven there,
  // so the block samples it at the end of the cycle in which the point holds.
  task automatic reset_pick(string kind, longint unsigned delay_max, int unsigned cycles,
                            longint unsigned limit, string where);
    longint unsigned begin_cycle;
    longint unsigned delay;
    bit fired;
    bit first_seen;
    delay = kind == "job_first" ? 0 : longint'(rand_range(rng, 0, int'(delay_max)));
    begin_cycle = cycle;
    fired = 1'b0;
    first_seen = 1'b0;
    log_line($sformatf("HOST reset_pick %s from cycle %0d after %0d cycles", kind, begin_cycle,
                       delay));
    fork
      begin
        logic [DATA_W-1:0] data;
        logic [1:0] resp;
        longint unsigned ar_cycle;
        bit aborted;
        while (!fired && !failed) begin
          reg_read(REG_STATUS, data, resp, ar_cycle, aborted);
          if (!aborted && resp != OKAY) fail($sformatf("%s: STATUS read not OKAY", where));
        end
      end
      begin
        bit hit;
        bit reg_busy;
        forever begin
          @(negedge i_clk);
          reg_busy = reg_access;
          case (kind)
            "job_first": hit = i_port_ar;
            "ar":        hit = i_port_ar;
            "r_mid":     hit = i_port_r_mid;
            "aw":        hit = i_port_aw;
            "w_mid":     hit = w_mid_burst;
            "b":         hit = i_port_b;
            default:     hit = reg_busy;
          endcase
          if (cycle - begin_cycle >= delay && hit) break;
          if (cycle - begin_cycle > limit) begin
            fail($sformatf("%s: reset point %s not reached in %0d cycles", where, kind, limit));
            break;
          end
        end
        log_line($sformatf("HOST reset_pick %s in cycle %0d, register access %0d, %0d read and %0d write beats",
                           kind, cycle, reg_busy, rd_beats, wr_beats));
        fired = 1'b1;
        apply_reset(cycles, 1'b1);
      end
    join
  endtask

  // Poll STATUS until a field holds a value
  task automatic poll_status(logic [DATA_W-1:0] mask, logic [DATA_W-1:0] value,
                             longint unsigned limit, string where, bit stop_on_idle,
                             output logic [DATA_W-1:0] status);
    logic [1:0] resp;
    longint unsigned ar_cycle;
    longint unsigned begin_cycle;
    bit aborted;
    begin_cycle = cycle;
    forever begin
      reg_read(REG_STATUS, status, resp, ar_cycle, aborted);
      if (aborted || failed) return;
      if (resp != OKAY) fail($sformatf("%s: STATUS answered %0d", where, resp));
      if ((status & mask) == value) return;
      if (stop_on_idle && !status[BUSY_BIT]) begin
        fail($sformatf("%s: the job ended before STATUS read %08h under mask %08h", where, value,
                       mask));
        return;
      end
      if (cycle - begin_cycle > limit) begin
        fail($sformatf("%s: STATUS reads %08h after %0d cycles", where, status,
                       cycle - begin_cycle));
        return;
      end
    end
  endtask

  // Results, counters and status of the job that just ended
  task automatic dump_job();
    logic [DATA_W-1:0] value;
    logic [1:0] resp;
    longint unsigned ar_cycle;
    bit aborted;
    string line;
    line = $sformatf("J %0d", job_index);
    reg_read(REG_STATUS, value, resp, ar_cycle, aborted);
    line = {line, $sformatf(" %08h", value)};
    reg_read(REG_IRQ_STATUS, value, resp, ar_cycle, aborted);
    line = {line, $sformatf(" %08h", value)};
    for (int i = 0; i < RESULTS; i++) begin
      reg_read(REG_RES_VOXELS + ADDR_W'(4 * i), value, resp, ar_cycle, aborted);
      line = {line, $sformatf(" %08h", value)};
    end
    for (int i = 0; i < COUNTERS; i++) begin
      reg_read(REG_COUNTERS + ADDR_W'(4 * i), value, resp, ar_cycle, aborted);
      line = {line, $sformatf(" %08h", value)};
    end
    if (aborted) return;
    line = {line, $sformatf(" %0d %0d %0d %0d %0d", start_cycle, cycle, rd_bursts, wr_bursts,
                            violations)};
    if (regs_fd != 0) $fdisplay(regs_fd, "%s", line);
  endtask

  // Wait on a memory count of the current job
  task automatic wait_count(string what, longint unsigned target, longint unsigned limit,
                            string where);
    longint unsigned begin_cycle;
    longint unsigned count;
    begin_cycle = cycle;
    forever begin
      count = what == "rd" ? rd_beats : what == "wr" ? wr_beats : longint'(w_mid_burst);
      if (count >= target) return;
      @(posedge i_clk);
      if (cycle - begin_cycle > limit) begin
        fail($sformatf("%s: %0d %s after %0d cycles, waiting for %0d", where, count, what,
                       limit, target));
        return;
      end
    end
  endtask

  // Clear DONE with back-to-back writes until the interrupt has risen, so that one write
  // may meet the cycle in which DONE is set
  task automatic race_w1c(int unsigned delay, longint unsigned limit, string where);
    logic [1:0] resp;
    longint unsigned hs_cycle;
    longint unsigned begin_cycle;
    int unsigned after;
    bit aborted;
    begin_cycle = cycle;
    irq_seen = 1'b0;
    after = 0;
    repeat (delay) @(posedge i_clk);
    u_axil.set_fixed(1'b1);
    while (after < 2) begin
      reg_write(REG_IRQ_STATUS, 32'h1, '1, resp, hs_cycle, aborted);
      if (aborted || failed) break;
      if (irq_seen) after++;
      if (cycle - begin_cycle > limit) begin
        fail($sformatf("%s: the interrupt did not rise in %0d cycles", where, limit));
        break;
      end
    end
    u_axil.set_fixed(1'b0);
  endtask

  // A register write and a read of the same address presented together,
  // logged as reg_write and reg_read do
  task automatic write_and_read(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] wdata,
                                string where, output logic [DATA_W-1:0] rdata,
                                output bit aborted);
    logic [1:0] resp;
    logic [1:0] read_resp;
    longint unsigned hs_cycle;
    longint unsigned b_rise;
    longint unsigned ar_cycle;
    longint unsigned probe_b_delay;
    logic [DATA_W/8-1:0] strobes;
    bit write_done;
    bit read_done;
    string problems[$];
    strobes = '1;
    u_axil.write_beside_read(addr, wdata, addr, resp, hs_cycle, b_rise, write_done, rdata,
                             read_resp, ar_cycle, read_done, probe_b_delay, aborted, problems);
    foreach (problems[i]) fail($sformatf("%s: %s", where, problems[i]));

    // Log the accesses that ended, the write with the cycle in which bvalid rose
    if (write_done) last_hs_cycle = hs_cycle;
    if (regs_fd != 0 && write_done) begin
      $fdisplay(regs_fd, "W %0d %03h %08h %01h %0d %0d %0d", job_index, addr, wdata, strobes,
                resp, hs_cycle, b_rise);
    end
    if (regs_fd != 0 && read_done) begin
      $fdisplay(regs_fd, "R %0d %03h %08h %0d %0d", job_index, addr, rdata, read_resp, ar_cycle);
    end
    if (aborted) return;

    // Check the timing of the B beats and the responses
    if (b_rise != hs_cycle + 1) begin
      fail($sformatf("%s: bvalid of write %03h rose in cycle %0d, taken in %0d", where, addr,
                     b_rise, hs_cycle));
    end
    if (probe_b_delay != 1) begin
      fail($sformatf("%s: bvalid of the write of no bytes rose %0d cycles after it was taken",
                     where, probe_b_delay));
    end
    if (resp != OKAY || read_resp != OKAY) begin
      fail($sformatf("%s: write answered %s, read %s", where, u_axil.resp_name(resp),
                     u_axil.resp_name(read_resp)));
    end
  endtask

  task automatic run_script();
    string words[$];
    for (int n = 0; n < script.size() && !failed; n++) begin
      logic [DATA_W-1:0] data;
      logic [1:0] resp;
      longint unsigned ar_cycle;
      longint unsigned hs_cycle;
      longint unsigned begin_cycle;
      bit aborted;
      string where;
      split_words(script[n], words);
      where = $sformatf("script.txt line %0d (%s)", script_line[n], words[0]);
      begin_cycle = cycle;
      case (words[0])
        "job": begin
          job_begin(num(words[1]));
          event_line($sformatf("job %0d %0d", job_index, cycle));
        end
        "write", "write_strb": begin
          logic [DATA_W/8-1:0] strb;
          int resp_word;
          strb = words[0] == "write" ? '1 : num(words[3]);
          resp_word = words[0] == "write" ? 3 : 4;
          reg_write(num(words[1]), num(words[2]), strb, resp, hs_cycle, aborted);
          if (!aborted && resp != num(words[resp_word])) begin
            fail($sformatf("%s: write %s of %s answered %s, expected %s", where, words[1],
                           words[2], u_axil.resp_name(resp),
                           u_axil.resp_name(num(words[resp_word]))));
          end
        end
        "read": begin
          reg_read(num(words[1]), data, resp, ar_cycle, aborted);
          if (!aborted && (resp != num(words[4]) || (data & num(words[3])) != num(words[2]))) begin
            fail($sformatf("%s: read %s gave %08h %s, expected %08h mask %08h %s", where,
                           words[1], data, u_axil.resp_name(resp), num(words[2]), num(words[3]),
                           u_axil.resp_name(num(words[4]))));
          end
        end
        "read_at", "read_reset": begin
          // A read presented a given number of cycles after the last write was taken, or
          // after the first cycle out of reset
          longint unsigned base;
          base = words[0] == "read_at" ? last_hs_cycle : reset_release;
          while (cycle < base + num(words[1])) @(posedge i_clk);
          u_axil.set_fixed(1'b1);
          reg_read(num(words[2]), data, resp, ar_cycle, aborted);
          u_axil.set_fixed(1'b0);
          if (!aborted && (resp != num(words[5]) || (data & num(words[4])) != num(words[3]))) begin
            fail($sformatf("%s: read %s in cycle %0d gave %08h %s, expected %08h mask %08h",
                           where, words[2], ar_cycle, data, u_axil.resp_name(resp),
                           num(words[3]), num(words[4])));
          end
        end
        "start", "start_ctrl": begin
          data = words[0] == "start" ? 32'h1 : DATA_W'(num(words[1]));
          reg_write(REG_CTRL, data, '1, resp, hs_cycle, aborted);
          if (!aborted && resp != OKAY) fail($sformatf("%s: START answered %0d", where, resp));
          start_cycle = hs_cycle;
          event_line($sformatf("start %0d %0d", job_index, hs_cycle));
        end
        "wait_idle": poll_status(32'h1, 32'h0, num(words[1]), where, 1'b0, data);
        "wait_irq": begin
          while (!i_irq && !failed) begin
            @(posedge i_clk);
            if (cycle - begin_cycle > num(words[1])) begin
              fail($sformatf("%s: no interrupt in %0d cycles", where, num(words[1])));
            end
          end
          poll_status(32'h1, 32'h0, 8, where, 1'b0, data);
        end
        "wait_phase": begin
          poll_status(32'h71, 32'h1 | (32'(num(words[1])) << PHASE_LSB), num(words[2]), where,
                      1'b1, data);
        end
        "wait_cycles": repeat (num(words[1])) @(posedge i_clk);
        "wait_rd_beats": wait_count("rd", num(words[1]), num(words[2]), where);
        "wait_wr_beats": wait_count("wr", num(words[1]), num(words[2]), where);
        "wait_mid_burst": wait_count("mid", 1, num(words[1]), where);
        "dump": dump_job();
        "reset": apply_reset(num(words[1]));
        "reset_pick": reset_pick(words[1], num(words[2]), num(words[3]), num(words[4]), where);
        "mem_error": begin
          case (words[1])
            "rd": rd_err_burst = int'(num(words[2]));
            "wr": wr_err_burst = int'(num(words[2]));
            "rd_beat": rd_err_beat = longint'(num(words[2]));
            default: wr_err_beat = longint'(num(words[2]));
          endcase
          if (words[1].substr(0, 1) == "rd") rd_err_resp = 2'(num(words[3]));
          else wr_err_resp = 2'(num(words[3]));
        end
        "race_w1c": race_w1c(num(words[1]), num(words[2]), where);
        "irq_level": begin
          // The interrupt follows the registers one cycle later, so give it two
          repeat (2) @(posedge i_clk);
          if (i_irq !== 1'(num(words[1]))) begin
            fail($sformatf("%s: o_irq is %b, expected %0d", where, i_irq, num(words[1])));
          end
        end
        "ref_done": begin
          // The interrupt rises two cycles after the edge that sets DONE
          if (irq_rise < start_cycle + 2) fail($sformatf("%s: no interrupt since START", where));
          done_offset = longint'(irq_rise) - 2 - longint'(start_cycle);
          event_line($sformatf("ref_done %0d %0d", job_index, done_offset));
        end
        "abort_at": begin
          // ABORT taken a given number of cycles from the edge at which the reference job set
          // DONE, counted from this job's START
          longint target;
          target = longint'(start_cycle) + done_offset + longint'(int'(num(words[1])) - 16);
          if (done_offset < 0 || longint'(cycle) >= target - 1) begin
            fail($sformatf("%s: cycle %0d is too late for an ABORT in cycle %0d", where, cycle,
                           target));
          end
          while (longint'(cycle) < target - 1) @(posedge i_clk);
          u_axil.set_fixed(1'b1);
          reg_write(REG_CTRL, 32'h2, '1, resp, hs_cycle, aborted);
          u_axil.set_fixed(1'b0);
          event_line($sformatf("abort_at %0d %0d %0d", job_index, target, hs_cycle));
        end
        "write_read": begin
          write_and_read(num(words[1]), num(words[2]), where, data, aborted);
          if (!aborted && (data & num(words[3])) != (num(words[2]) & num(words[3]))) begin
            fail($sformatf("%s: read of %s beside a write gave %08h, not the written %08h",
                           where, words[1], data, num(words[2])));
          end
        end
        "end": begin
          log_line($sformatf("HOST script done at cycle %0d, %0d resets", cycle, reset_count));
          pass();
        end
        default: fail($sformatf("%s: unknown command", where));
      endcase
    end
    fail("script ended without 'end'");
  endtask

  initial begin : main
    string dir;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    open_files(dir);
    load_image({dir, "/mem.txt"});
    load_script({dir, "/script.txt"});
    if (failed) disable main;
    apply_reset(4);
    run_script();
  end

endmodule
