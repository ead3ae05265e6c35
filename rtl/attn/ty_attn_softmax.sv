// Softmax: four passes, each on its own query

module ty_attn_softmax
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
#(
    parameter bit BIAS_EN = 1'b1
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_flush,
    input logic  [        1:0]            i_h_log2,
    input fp32_t [  MAX_H-1:0]            i_scale,
    input logic                           i_bias_on,
    input fp32_t [OFFSETS-1:0][MAX_H-1:0] i_bias,

    // Logits, four keys a group
    input  logic      i_group_valid,
    input  sm_group_t i_group,
    output logic      o_group_pop,

    // Weights, two keys a row, and each query's weight sums
    output logic       o_wrow_valid,
    output sm_wrow_t   o_wrow,
    input  logic       i_wrow_pop,
    output logic       o_wsum_valid,
    output sm_wsum_t   o_wsum,
    input  logic       i_wsum_pop,
    output logic       o_start,
    output query_idx_t o_start_qidx
);

  // Groups wait here for pass 1
  logic      group_valid;
  logic      group_room;
  sm_group_t group;

  ty_fifo_2p #(
      .DATA_W($bits(sm_group_t)),
      .DEPTH (GROUP_DEPTH)
  ) u_groups (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_group_valid),
      .o_ready(group_room),
      .i_data (i_group),
      .o_valid(group_valid),
      .i_ready(o_group_pop),
      .o_data (group),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy is not needed
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Pass 1: reference key
  logic     lrow_valid;
  sm_lrow_t lrow;
  logic     lrow_pop;
  logic     ref_valid;
  sm_ref_t  ref_head;
  logic     ref_pop;

  ty_attn_sm_ref #(
      .BIAS_EN(BIAS_EN)
  ) u_ref (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_h_log2     (i_h_log2),
      .i_scale      (i_scale),
      .i_bias_on    (i_bias_on),
      .i_bias       (i_bias),
      .i_group_valid(group_valid),
      .i_group      (group),
      .o_group_pop  (o_group_pop),
      .o_row_valid  (lrow_valid),
      .o_row        (lrow),
      .i_row_pop    (lrow_pop),
      .o_ref_valid  (ref_valid),
      .o_ref        (ref_head),
      .i_ref_pop    (ref_pop)
  );

  // Pass 2: exponents and their maximum
  logic     erow_valid;
  sm_frow_t erow;
  logic     erow_pop;
  logic     max_valid;
  sm_head_t max_head;
  logic     max_pop;

  ty_attn_sm_max #(
      .BIAS_EN(BIAS_EN)
  ) u_max (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_h_log2   (i_h_log2),
      .i_scale    (i_scale),
      .i_bias_on  (i_bias_on),
      .i_bias     (i_bias),
      .i_row_valid(lrow_valid),
      .i_row      (lrow),
      .o_row_pop  (lrow_pop),
      .i_ref_valid(ref_valid),
      .i_ref      (ref_head),
      .o_ref_pop  (ref_pop),
      .o_row_valid(erow_valid),
      .o_row      (erow),
      .i_row_pop  (erow_pop),
      .o_max_valid(max_valid),
      .o_max      (max_head),
      .i_max_pop  (max_pop)
  );

  // Pass 3: exp, sums and reciprocals
  logic     prow_valid;
  sm_frow_t prow;
  logic     prow_pop;
  logic     recip_valid;
  sm_head_t recip_head;
  logic     recip_pop;

  ty_attn_sm_exp u_exp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_h_log2     (i_h_log2),
      .i_row_valid  (erow_valid),
      .i_row        (erow),
      .o_row_pop    (erow_pop),
      .i_max_valid  (max_valid),
      .i_max        (max_head),
      .o_max_pop    (max_pop),
      .o_row_valid  (prow_valid),
      .o_row        (prow),
      .i_row_pop    (prow_pop),
      .o_recip_valid(recip_valid),
      .o_recip      (recip_head),
      .i_recip_pop  (recip_pop)
  );

  // Pass 4: weights
  ty_attn_sm_weight u_weight (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_h_log2     (i_h_log2),
      .i_row_valid  (prow_valid),
      .i_row        (prow),
      .o_row_pop    (prow_pop),
      .i_recip_valid(recip_valid),
      .i_recip      (recip_head),
      .o_recip_pop  (recip_pop),
      .o_row_valid  (o_wrow_valid),
      .o_row        (o_wrow),
      .i_row_pop    (i_wrow_pop),
      .o_wsum_valid (o_wsum_valid),
      .o_wsum       (o_wsum),
      .i_wsum_pop   (i_wsum_pop),
      .o_start      (o_start),
      .o_start_qidx (o_start_qidx)
  );

`ifndef SYNTHESIS
  a_group_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_group_valid |-> group_room);
`endif

endmodule
