// AXI4-Lite host

// verilator coverage_off
module tb_axil_host #(
  parameter int unsigned     ADDR_W           = 12,
  parameter int unsigned     DATA_W           = 32,
  parameter int unsigned     RESPONSE_TIMEOUT = 2000,
  parameter longint unsigned RNG_SALT         = 1
) (
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  longint unsigned     i_cycle,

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

  // Points of the access in flight, for beats placed in step with it
  output logic                o_write_taken,
  output logic                o_b_first,
  output logic                o_read_taken,

  // An access presented or owed a response, for resets aimed at one
  output logic                o_access_open
);

  import tb_rand_pkg::*;

  localparam int unsigned MAX_GAP = 3;
  localparam int unsigned B_HOLD = 2;
  localparam logic [1:0] OKAY = 2'b00;

  longint unsigned rng;
  bit              just_reset;
  bit              fixed_timing;
  int unsigned     resets;

  // Access state, updated at the clock edge
  bit              wr_active;
  bit              aw_done_q;
  bit              w_done_q;
  bit              b_seen_q;
  bit              rd_active;
  bit              ar_done_q;

  // Bready and the host's view of bvalid are held low while b_hold is set
  bit              b_hold;
  logic            bready_q;
  logic            bvalid_open;
  assign o_bready = bready_q && !b_hold;
  assign bvalid_open = i_bvalid && !b_hold;

  initial begin
    rng = rng_init(RNG_SALT);
    o_awvalid = 1'b0;
    o_awaddr = '0;
    o_awprot = '0;
    o_wvalid = 1'b0;
    o_wdata = '0;
    o_wstrb = '0;
    bready_q = 1'b0;
    b_hold = 1'b0;
    o_arvalid = 1'b0;
    o_araddr = '0;
    o_arprot = '0;
    o_rready = 1'b0;
    wr_active = 1'b0;
    aw_done_q = 1'b0;
    w_done_q = 1'b0;
    b_seen_q = 1'b0;
    rd_active = 1'b0;
    ar_done_q = 1'b0;
  end

  // Flag the cycle in which a write has both halves taken, the first cycle of
  // its bvalid, and the cycle in which a read address is taken
  assign o_write_taken = wr_active && (aw_done_q || (o_awvalid && i_awready))
                         && (w_done_q || (o_wvalid && i_wready)) && !(aw_done_q && w_done_q);
  assign o_b_first = wr_active && aw_done_q && w_done_q && bvalid_open && !b_seen_q;
  assign o_read_taken = rd_active && o_arvalid && i_arready && !ar_done_q;

  function automatic string resp_name(logic [1:0] resp);
    case (resp)
      2'b00: return "OKAY";
      2'b01: return "EXOKAY";
      2'b10: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  // Drop every request as reset starts. An access in flight ends as aborted.
  task automatic reset_begin();
    o_awvalid <= 1'b0;
    o_wvalid <= 1'b0;
    bready_q <= 1'b0;
    b_hold <= 1'b0;
    o_arvalid <= 1'b0;
    o_rready <= 1'b0;
    wr_active <= 1'b0;
    rd_active <= 1'b0;
    resets++;
  endtask

  // Mark the next access as the first after reset, which must be taken at once
  task automatic reset_end();
    just_reset = 1'b1;
  endtask

  task automatic leave_first_cycle();
    just_reset = 1'b0;
  endtask

  // Present requests without random delays, and ready at once
  task automatic set_fixed(bit fixed);
    fixed_timing = fixed;
  endtask

  // One register write. AW and W go together or either one first, each
  // after a random delay, and bready follows the handshake by 0 to 2 cycles.
  // The handshake cycle is the one in which the second half is taken.
  task automatic write(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data,
                       logic [DATA_W/8-1:0] strb, output logic [1:0] resp,
                       output longint unsigned hs_cycle, output longint unsigned b_cycle,
                       output bit aborted, output string problem);
    int unsigned generation;
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned b_delay;
    int unsigned k;
    bit first;
    bit aw_done;
    bit w_done;
    generation = resets;
    first = just_reset;
    just_reset = 1'b0;
    aw_delay = 0;
    w_delay = 0;
    if (!first && !fixed_timing) begin
      case (rand_range(rng, 0, 2))
        0: begin
          aw_delay = rand_range(rng, 0, MAX_GAP);
          w_delay = aw_delay;
        end
        1: begin
          aw_delay = rand_range(rng, 0, MAX_GAP);
          w_delay = aw_delay + rand_range(rng, 1, MAX_GAP);
        end
        default: begin
          w_delay = rand_range(rng, 0, MAX_GAP);
          aw_delay = w_delay + rand_range(rng, 1, MAX_GAP);
        end
      endcase
    end
    b_delay = fixed_timing ? 0 : rand_range(rng, 0, 2);
    aborted = 1'b0;
    problem = "";
    aw_done = 1'b0;
    w_done = 1'b0;
    hs_cycle = 0;
    b_cycle = 0;
    resp = OKAY;
    k = 0;
    wr_active <= 1'b1;
    aw_done_q <= 1'b0;
    w_done_q <= 1'b0;
    b_seen_q <= 1'b0;
    o_awaddr <= addr;
    o_awprot <= 3'(rand_range(rng, 0, 7));
    o_wdata <= data;
    o_wstrb <= strb;
    o_awvalid <= aw_delay == 0;
    o_wvalid <= w_delay == 0;
    bready_q <= 1'b0;
    forever begin
      @(posedge i_clk);
      if (generation != resets) begin
        aborted = 1'b1;
        break;
      end
      if (o_awvalid && i_awready) aw_done = 1'b1;
      if (o_wvalid && i_wready) w_done = 1'b1;
      if (first && k == 0 && !(aw_done && w_done)) begin
        problem = $sformatf("register port: write of %03h not taken in the first cycle after reset",
                            addr);
        break;
      end
      if (bvalid_open && b_cycle == 0) begin
        if (hs_cycle == 0) begin
          problem = $sformatf("register port: bvalid before write %03h was taken", addr);
          break;
        end
        b_cycle = i_cycle;
      end
      if (aw_done && w_done && hs_cycle == 0) hs_cycle = i_cycle;
      if (o_bready && i_bvalid) begin
        resp = i_bresp;
        break;
      end
      k++;
      if (k > RESPONSE_TIMEOUT) begin
        problem = $sformatf("register port: write of %03h not answered in %0d cycles", addr,
                            RESPONSE_TIMEOUT);
        break;
      end
      o_awvalid <= !aw_done && k >= aw_delay;
      o_wvalid <= !w_done && k >= w_delay;
      bready_q <= aw_done && w_done && k >= b_delay;
      aw_done_q <= aw_done;
      w_done_q <= w_done;
      b_seen_q <= b_cycle != 0;
    end
    if (problem != "") aborted = 1'b1;
    o_awvalid <= 1'b0;
    o_wvalid <= 1'b0;
    bready_q <= 1'b0;
    wr_active <= 1'b0;
  endtask

  // One register read. AR goes after a random delay and rready follows it
  // by 0 to 2 cycles.
  task automatic read(logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      output logic [1:0] resp, output longint unsigned ar_cycle,
                      output bit aborted, output string problem);
    int unsigned generation;
    int unsigned ar_delay;
    int unsigned r_delay;
    int unsigned k;
    bit first;
    bit ar_done;
    generation = resets;
    first = just_reset;
    just_reset = 1'b0;
    ar_delay = first || fixed_timing ? 0 : rand_range(rng, 0, MAX_GAP);
    r_delay = rand_range(rng, 0, 2);
    aborted = 1'b0;
    problem = "";
    ar_done = 1'b0;
    ar_cycle = 0;
    data = '0;
    resp = OKAY;
    k = 0;
    rd_active <= 1'b1;
    ar_done_q <= 1'b0;
    o_araddr <= addr;
    o_arprot <= 3'(rand_range(rng, 0, 7));
    o_arvalid <= ar_delay == 0;
    o_rready <= 1'b0;
    forever begin
      @(posedge i_clk);
      if (generation != resets) begin
        aborted = 1'b1;
        break;
      end
      if (i_rvalid && !ar_done) begin
        problem = $sformatf("register port: rvalid before read %03h was taken", addr);
        break;
      end
      if (o_arvalid && i_arready) begin
        ar_done = 1'b1;
        ar_cycle = i_cycle;
      end
      if (first && k == 0 && !ar_done) begin
        problem = $sformatf("register port: read of %03h not taken in the first cycle after reset",
                            addr);
        break;
      end
      if (o_rready && i_rvalid) begin
        data = i_rdata;
        resp = i_rresp;
        break;
      end
      k++;
      if (k > RESPONSE_TIMEOUT) begin
        problem = $sformatf("register port: read of %03h not answered in %0d cycles", addr,
                            RESPONSE_TIMEOUT);
        break;
      end
      o_arvalid <= !ar_done && k >= ar_delay;
      o_rready <= ar_done && k >= r_delay;
      ar_done_q <= ar_done;
    end
    if (problem != "") aborted = 1'b1;
    o_arvalid <= 1'b0;
    o_rready <= 1'b0;
    rd_active <= 1'b0;
  endtask

  // A write and a read presented together, then a write of no bytes to the
  // write's address while the read may still wait. Bready stays low in the
  // first B_HOLD cycles of the write's bvalid, so that a read served before
  // the B is taken shows. The read may be taken with the write's last half or
  // later, its R beat must follow the B, and no other AW or W may be taken
  // until the read has been answered. The problems found are returned, and
  // the order is checked only when all three accesses ended normally.
  task automatic write_beside_read(logic [ADDR_W-1:0] waddr, logic [DATA_W-1:0] wdata,
                                   logic [ADDR_W-1:0] raddr, output logic [1:0] wresp,
                                   output longint unsigned hs_cycle,
                                   output longint unsigned b_rise, output bit write_done,
                                   output logic [DATA_W-1:0] rdata, output logic [1:0] rresp,
                                   output longint unsigned ar_cycle, output bit read_done,
                                   output longint unsigned probe_b_delay, output bit aborted,
                                   output string problems[$]);
    longint unsigned b_cycle;
    longint unsigned probe_hs_cycle;
    longint unsigned probe_b_cycle;
    longint unsigned b_taken;
    longint unsigned r_first;
    longint unsigned r_taken;
    longint unsigned extra_cycle;
    int unsigned b_waited;
    int unsigned aw_taken;
    int unsigned w_taken;
    logic [1:0] probe_resp;
    string extra_name;
    string write_problem;
    string read_problem;
    string probe_problem;
    bit write_aborted;
    bit read_aborted;
    bit probe_aborted;
    bit served;
    realtime served_time;
    b_rise = 0;
    b_taken = 0;
    b_waited = 0;
    r_first = 0;
    r_taken = 0;
    extra_cycle = 0;
    extra_name = "";
    aw_taken = 0;
    w_taken = 0;
    served = 1'b0;
    probe_aborted = 1'b1;
    probe_problem = "";
    probe_resp = OKAY;
    probe_hs_cycle = 0;
    probe_b_cycle = 0;
    problems = {};
    set_fixed(1'b1);
    b_hold <= 1'b1;
    fork
      begin
        fork
          begin
            write(waddr, wdata, '1, wresp, hs_cycle, b_cycle, write_aborted, write_problem);
            if (!write_aborted) begin
              write(waddr, '0, '0, probe_resp, probe_hs_cycle, probe_b_cycle, probe_aborted,
                    probe_problem);
            end
          end
          read(raddr, rdata, rresp, ar_cycle, read_aborted, read_problem);
        join
        served = 1'b1;
        served_time = $realtime;
      end

      // Note every handshake until both accesses and the probe are done
      while (!served) begin
        @(posedge i_clk);
        if (o_awvalid && i_awready) begin
          aw_taken++;
          if (aw_taken > 1 && extra_cycle == 0) begin
            extra_cycle = i_cycle;
            extra_name = "AW";
          end
        end
        if (o_wvalid && i_wready) begin
          w_taken++;
          if (w_taken > 1 && extra_cycle == 0) begin
            extra_cycle = i_cycle;
            extra_name = "W";
          end
        end
        if (i_bvalid && b_rise == 0) b_rise = i_cycle;
        if (i_bvalid && b_hold) begin
          b_waited++;
          if (b_waited == B_HOLD) b_hold <= 1'b0;
        end
        if (o_bready && i_bvalid && b_taken == 0) b_taken = i_cycle;
        if (i_rvalid && r_first == 0) r_first = i_cycle;
        if (o_rready && i_rvalid && r_taken == 0) r_taken = i_cycle;
      end
    join

    // Return after the edge that ended the last access, whichever order the simulator woke
    // the processes in. A next access started in that time step would drive the requests
    // from another process than the one that clears them, and their order is then not kept.
    if ($realtime == served_time) @(posedge i_clk);
    if (b_hold) b_hold <= 1'b0;
    set_fixed(1'b0);
    write_done = !write_aborted;
    read_done = !read_aborted;
    probe_b_delay = probe_b_cycle - probe_hs_cycle;
    aborted = write_aborted || read_aborted || probe_aborted;
    if (write_problem != "") problems.push_back(write_problem);
    if (read_problem != "") problems.push_back(read_problem);
    if (probe_problem != "") problems.push_back({"write of no bytes: ", probe_problem});
    if (aborted) return;

    // Check the order against the write's handshakes
    if (ar_cycle < hs_cycle) begin
      problems.push_back($sformatf("read of %03h taken in cycle %0d, before the write in %0d",
                                   raddr, ar_cycle, hs_cycle));
    end
    if (r_first <= b_taken) begin
      problems.push_back($sformatf(
          "read of %03h answered in cycle %0d, not after the write's B in %0d", raddr, r_first,
          b_taken));
    end
    if (aw_taken != 2 || w_taken != 2) begin
      problems.push_back($sformatf("%0d AW and %0d W handshakes for two writes", aw_taken,
                                   w_taken));
    end else if (extra_cycle < r_taken) begin
      problems.push_back($sformatf(
          "%s of the second write taken in cycle %0d, before the read's R in %0d", extra_name,
          extra_cycle, r_taken));
    end
    if (probe_resp !== OKAY) begin
      problems.push_back($sformatf("write of no bytes answered %s", resp_name(probe_resp)));
    end
  endtask

  // Track the access at the ports themselves, because the simulator used for coverage does not
  // see this driver's task state from outside
  logic read_open;
  logic write_open;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_open <= 1'b0;
      write_open <= 1'b0;
    end else begin
      if (o_arvalid && i_arready) read_open <= 1'b1;
      if (i_rvalid && o_rready) read_open <= 1'b0;
      if ((o_awvalid && i_awready) || (o_wvalid && i_wready)) write_open <= 1'b1;
      if (i_bvalid && o_bready) write_open <= 1'b0;
    end
  end

  assign o_access_open = o_arvalid || o_awvalid || o_wvalid || read_open || write_open;

endmodule
