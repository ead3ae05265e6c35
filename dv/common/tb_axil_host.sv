// AXI4-Lite host

// verilator coverage_off
module tb_axil_host #(
  parameter int unsigned     ADDR_W           = 12,
  parameter int unsigned     DATA_W           = 32,
  parameter int unsigned     RESPONSE_TIMEOUT = 2000,
  parameter longint unsigned RNG_SALT         = 1
) (
  input  logic                i_clk,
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
  output logic                o_read_taken
);

  import tb_rand_pkg::*;

  localparam int unsigned MAX_GAP = 3;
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

  initial begin
    rng = rng_init(RNG_SALT);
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
  assign o_b_first = wr_active && aw_done_q && w_done_q && i_bvalid && !b_seen_q;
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
    o_bready <= 1'b0;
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
    o_bready <= 1'b0;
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
      if (i_bvalid && b_cycle == 0) begin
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
      o_bready <= aw_done && w_done && k >= b_delay;
      aw_done_q <= aw_done;
      w_done_q <= w_done;
      b_seen_q <= b_cycle != 0;
    end
    if (problem != "") aborted = 1'b1;
    o_awvalid <= 1'b0;
    o_wvalid <= 1'b0;
    o_bready <= 1'b0;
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

endmodule
