// Histogram buffers

module ty_lhr_hist
  import ty_lhr_pkg::*;
#(
    localparam int unsigned BUF_W = $clog2(BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Increments from ingest
    input logic [LANES-1:0]                 i_inc_valid,
    input logic [BUF_W-1:0]                 i_inc_buf,
    input logic [LANES-1:0][LANE_BIN_W-1:0] i_inc_bin,

    // Buffer hand-over
    input  logic                             i_accum_start,
    input  logic [  BUF_W-1:0]               i_accum_buf,
    output logic [BUFFERS-1:0]               o_accum_idle,
    output logic [BUFFERS-1:0][CHANNELS-1:0] o_sat,

    // Clear pass of both buffers
    input  logic i_clear_start,
    output logic o_clearing,

    // Process pass
    input  logic             i_pass_start,
    input  logic [BUF_W-1:0] i_pass_buf,
    input  logic             i_pass_abort,
    output logic             o_pass_done,

    // Words to the peak lanes
    output logic [LANES-1:0]                  o_word_valid,
    input  logic [LANES-1:0]                  i_word_ready,
    output logic [LANES-1:0][HIST_WORD_W-1:0] o_word
);

  localparam logic [HIST_ADDR_W-1:0] LAST_WORD = HIST_ADDR_W'(HIST_WORDS - 1);

  logic                                                   clear_active_r;
  logic [HIST_ADDR_W-1:0]                                 clear_addr_r;
  logic                                                   pass_running_r;
  logic [      LANES-1:0]                                 lane_done;
  logic [      LANES-1:0][BUFFERS-1:0]                    lane_idle;
  logic [      LANES-1:0][BUFFERS-1:0][LANE_CHANNELS-1:0] lane_sat;

  // Clear one word of every buffer a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_active_r <= 1'b0;
    end else if (i_clear_start) begin
      clear_active_r <= 1'b1;
    end else if (clear_active_r && clear_addr_r == LAST_WORD) begin
      clear_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear_start) clear_addr_r <= '0;
    else if (clear_active_r) clear_addr_r <= clear_addr_r + 1'b1;
  end

  assign o_clearing = clear_active_r;

  // Report the pass once every lane has written its last zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_abort) begin
      pass_running_r <= 1'b0;
    end else if (i_pass_start) begin
      pass_running_r <= 1'b1;
    end else if (o_pass_done) begin
      pass_running_r <= 1'b0;
    end
  end

  assign o_pass_done = pass_running_r && &lane_done;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    ty_lhr_hist_lane u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_inc_valid  (i_inc_valid[l]),
        .i_inc_buf    (i_inc_buf),
        .i_inc_bin    (i_inc_bin[l]),
        .i_accum_start(i_accum_start),
        .i_accum_buf  (i_accum_buf),
        .o_accum_idle (lane_idle[l]),
        .o_sat        (lane_sat[l]),
        .i_clear_start(i_clear_start),
        .i_clear_write(clear_active_r),
        .i_clear_addr (clear_addr_r),
        .i_pass_start (i_pass_start),
        .i_pass_buf   (i_pass_buf),
        .i_pass_abort (i_pass_abort),
        .o_pass_done  (lane_done[l]),
        .o_word_valid (o_word_valid[l]),
        .i_word_ready (i_word_ready[l]),
        .o_word       (o_word[l])
    );
  end

  // Gather the drain and saturation flags by buffer
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      o_accum_idle[b] = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        o_accum_idle[b] = o_accum_idle[b] && lane_idle[l][b];
        o_sat[b][l*LANE_CHANNELS+:LANE_CHANNELS] = lane_sat[l][b];
      end
    end
  end

`ifndef SYNTHESIS
  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear_active_r |-> !i_pass_start && !pass_running_r && !i_clear_start);
  a_pass_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pass_start |-> !pass_running_r || o_pass_done);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass_done |=> !o_pass_done);
`endif

endmodule
