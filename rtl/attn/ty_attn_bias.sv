// Relative-position bias table

module ty_attn_bias
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_flush,
    input logic     i_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bias switch, its address and H matter here
    input job_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic     o_req_valid,
    input  logic     i_req_ready,
    output rd_req_t  o_req,
    input  logic     i_beat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read errors are handled by the command processor
    input  rd_beat_t i_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                           o_ready,
    output logic                           o_err_valid,
    output fp32_t [OFFSETS-1:0][MAX_H-1:0] o_table
);

  typedef enum logic [1:0] {
    BS_IDLE    = 2'd0,
    BS_REQUEST = 2'd1,
    BS_LOAD    = 2'd2,
    BS_READY   = 2'd3
  } bias_state_e;

  bias_state_e                           state_r;
  bias_state_e                           state_nxt;
  logic        [OFFSET_W-1:0]            row_r;
  logic        [OFFSET_W-1:0]            row_nxt;
  logic                                  err_r;
  logic                                  err_nxt;
  logic                                  err_pulse_r;
  logic        [   MAX_H-1:0]            used;
  logic                                  bad;

  fp32_t       [ OFFSETS-1:0][MAX_H-1:0] table_r;
  logic        [         1:0]            h_log2_r;
  addr_t                                 addr_r;

  // Job fields in flops
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      h_log2_r <= i_cfg.h_log2;
      addr_r   <= i_cfg.bias_addr;
    end
  end

  // Heads below H are checked
  always_comb begin
    for (int h = 0; h < MAX_H; h++) used[h] = (h < (1 << h_log2_r));
    bad = 1'b0;
    for (int h = 0; h < MAX_H; h++) begin
      if (used[h] && i_beat.data[32*h+23+:8] >= BIAS_EXP_LIMIT) bad = 1'b1;
    end
  end

  // Load sequence
  always_comb begin
    state_nxt = state_r;
    row_nxt   = row_r;
    err_nxt   = err_r;
    case (state_r)
      BS_REQUEST: if (i_req_ready) state_nxt = BS_LOAD;
      BS_LOAD: begin
        if (i_beat_valid) begin
          row_nxt = row_r + 1'b1;
          if (bad) err_nxt = 1'b1;
          if (i_beat.last || row_r == OFFSET_W'(OFFSETS - 1)) state_nxt = BS_READY;
        end
      end
      default: ;
    endcase
    if (i_start) begin
      state_nxt = i_cfg.bias_on ? BS_REQUEST : BS_READY;
      row_nxt   = '0;
      err_nxt   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r     <= BS_IDLE;
      row_r       <= '0;
      err_r       <= 1'b0;
      err_pulse_r <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      row_r       <= row_nxt;
      err_r       <= err_nxt;
      err_pulse_r <= err_nxt && !err_r;
    end
  end

  // Table, not reset
  always_ff @(posedge i_clk) begin
    if (state_r == BS_LOAD && i_beat_valid && row_r < OFFSET_W'(OFFSETS)) begin
      table_r[row_r] <= i_beat.data[MAX_H*32-1:0];
    end
  end

  assign o_req_valid  = (state_r == BS_REQUEST);
  assign o_req.addr   = addr_r;
  assign o_req.len    = AXI_LEN_W'(OFFSETS - 1);
  assign o_req.sub_id = '0;
  assign o_ready      = (state_r == BS_READY) && !err_r;
  assign o_err_valid  = err_pulse_r;
  assign o_table      = table_r;

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_start)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_no_stray_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_beat_valid |-> state_r == BS_LOAD);
`endif

endmodule
