// Logit packer: four keys a group, in selection order

module ty_attn_pack
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic                                   i_valid,
    input qk_tag_t                                i_tag,
    input logit_t  [GATHER_POINTS-1:0][MAX_H-1:0] i_logit,

    output logic      o_valid,
    output sm_group_t o_group
);

  localparam int unsigned CARRY = GATHER_POINTS - 1;
  localparam int unsigned SPAN = CARRY + GATHER_POINTS;

  logic       [GROUP_CNT_W-1:0]               carry_n_r;
  logic       [GROUP_CNT_W-1:0]               carry_n_nxt;
  logit_t     [      CARRY-1:0][   MAX_H-1:0] carry_logit_r;
  logic       [      CARRY-1:0][OFFSET_W-1:0] carry_off_r;
  query_idx_t                                 carry_qidx_r;
  logic                                       flush_pending_r;
  logic                                       flush_pending_nxt;

  // Carried keys followed by the keys of the beat
  logit_t     [       SPAN-1:0][   MAX_H-1:0] span_logit;
  logic       [       SPAN-1:0][OFFSET_W-1:0] span_off;
  logic       [            3:0]               total;

  always_comb begin
    total = 4'(carry_n_r) + 4'(i_tag.count);
    for (int i = 0; i < SPAN; i++) begin
      span_logit[i] = '0;
      span_off[i]   = '0;
      if (i < CARRY && 4'(i) < 4'(carry_n_r)) begin
        span_logit[i] = carry_logit_r[i];
        span_off[i]   = carry_off_r[i];
      end else begin
        for (int g = 0; g < GATHER_POINTS; g++) begin
          if (4'(i) == 4'(carry_n_r) + 4'(g)) begin
            span_logit[i] = i_logit[g];
            span_off[i]   = i_tag.off[g];
          end
        end
      end
    end
  end

  // Emit a full group, the final partial group, or the leftover of a
  // final beat one cycle late
  always_comb begin
    o_valid           = 1'b0;
    o_group           = '0;
    o_group.qidx      = i_tag.qidx;
    carry_n_nxt       = carry_n_r;
    flush_pending_nxt = 1'b0;
    if (flush_pending_r) begin
      o_valid       = 1'b1;
      o_group.qidx  = carry_qidx_r;
      o_group.last  = 1'b1;
      o_group.count = carry_n_r;
      for (int i = 0; i < CARRY; i++) begin
        o_group.logit[i] = carry_logit_r[i];
        o_group.off[i]   = carry_off_r[i];
      end
      carry_n_nxt = '0;
    end else if (i_valid) begin
      for (int i = 0; i < GATHER_POINTS; i++) begin
        o_group.logit[i] = span_logit[i];
        o_group.off[i]   = span_off[i];
      end
      if (total >= 4'(GATHER_POINTS)) begin
        o_valid           = 1'b1;
        o_group.count     = GROUP_CNT_W'(GATHER_POINTS);
        o_group.last      = i_tag.last && (total == 4'(GATHER_POINTS));
        carry_n_nxt       = GROUP_CNT_W'(total - 4'(GATHER_POINTS));
        flush_pending_nxt = i_tag.last && (total != 4'(GATHER_POINTS));
        if (i_tag.last && total == 4'(GATHER_POINTS)) carry_n_nxt = '0;
      end else if (i_tag.last) begin
        o_valid       = 1'b1;
        o_group.count = GROUP_CNT_W'(total);
        o_group.last  = 1'b1;
        carry_n_nxt   = '0;
      end else begin
        carry_n_nxt = GROUP_CNT_W'(total);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      carry_n_r       <= '0;
      flush_pending_r <= 1'b0;
    end else begin
      carry_n_r       <= carry_n_nxt;
      flush_pending_r <= flush_pending_nxt;
    end
  end

  // Carried keys, not reset
  always_ff @(posedge i_clk) begin
    if (i_valid && !flush_pending_r) begin
      carry_qidx_r <= i_tag.qidx;
      for (int i = 0; i < CARRY; i++) begin
        if (total >= 4'(GATHER_POINTS)) begin
          carry_logit_r[i] <= span_logit[GATHER_POINTS+i];
          carry_off_r[i]   <= span_off[GATHER_POINTS+i];
        end else begin
          carry_logit_r[i] <= span_logit[i];
          carry_off_r[i]   <= span_off[i];
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_flush_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) flush_pending_r |-> !i_valid);
`endif

endmodule
