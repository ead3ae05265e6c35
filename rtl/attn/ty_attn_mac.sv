// MAC lanes, logit tree and value accumulators

module ty_attn_mac
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
(
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  logic                                          i_flush,
  input  logic [2:0]                                    i_d_log2,

  // Q.K, four keys
  input  logic                                          i_qk_valid,
  input  logic [MAX_C-1:0][7:0]                         i_q,
  input  logic [GATHER_POINTS-1:0][MAX_C-1:0][7:0]      i_k,
  output logic                                          o_qk_valid,
  output logic signed [GATHER_POINTS-1:0][MAX_H-1:0][LOGIT_W-1:0] o_logit,

  // A.V, two keys
  input  logic                                          i_av_valid,
  input  logic                                          i_av_first,
  input  logic                                          i_av_last,
  input  logic [1:0][MAX_C-1:0][WEIGHT_W-1:0]           i_w,
  input  logic [1:0][MAX_C-1:0][7:0]                    i_v,
  output logic                                          o_av_valid,
  output logic signed [MAX_C-1:0][ACC_W-1:0]            o_acc
);

  localparam int unsigned PROD_W = 17;
  localparam int unsigned GROUPS = MAC_LANES / MAX_C;

  // Operand select, lane (g, c)
  logic signed [GROUPS-1:0][MAX_C-1:0][8:0] op_a;
  logic signed [GROUPS-1:0][MAX_C-1:0][7:0] op_b;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int c = 0; c < MAX_C; c++) begin
        if (i_av_valid) begin
          op_a[g][c] = {1'b0, i_w[g/2][c][8*(g%2)+:8]};
          op_b[g][c] = i_v[g/2][c];
        end else begin
          op_a[g][c] = {i_q[c][7], i_q[c]};
          op_b[g][c] = i_k[g][c];
        end
      end
    end
  end

  // Stage 1: products
  logic signed [GROUPS-1:0][MAX_C-1:0][PROD_W-1:0] prod_r;
  logic                                           qk_1r;
  logic                                           av_1r;
  logic                                           first_1r;
  logic                                           last_1r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int c = 0; c < MAX_C; c++) begin
        prod_r[g][c] <= PROD_W'($signed(op_a[g][c]) * $signed(op_b[g][c]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      qk_1r <= 1'b0;
      av_1r <= 1'b0;
    end else begin
      qk_1r <= i_qk_valid && !i_av_valid;
      av_1r <= i_av_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    first_1r <= i_av_first;
    last_1r  <= i_av_last;
  end

  // Stage 2: first three tree levels, and each channel's byte sum
  logic signed [GROUPS-1:0][15:0][LOGIT_W-1:0] level2_r;
  logic signed [GROUPS-1:0][7:0][LOGIT_W-1:0]  level3_r;
  logic signed [MAX_C-1:0][ACC_W-1:0]          chan_r;
  logic                                        qk_2r;
  logic                                        av_2r;
  logic                                        first_2r;
  logic                                        last_2r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < 16; i++) begin
        level2_r[g][i] <= LOGIT_W'(prod_r[g][4*i]) + LOGIT_W'(prod_r[g][4*i+1])
            + LOGIT_W'(prod_r[g][4*i+2]) + LOGIT_W'(prod_r[g][4*i+3]);
      end
      for (int i = 0; i < 8; i++) begin
        level3_r[g][i] <= LOGIT_W'(prod_r[g][8*i]) + LOGIT_W'(prod_r[g][8*i+1])
            + LOGIT_W'(prod_r[g][8*i+2]) + LOGIT_W'(prod_r[g][8*i+3])
            + LOGIT_W'(prod_r[g][8*i+4]) + LOGIT_W'(prod_r[g][8*i+5])
            + LOGIT_W'(prod_r[g][8*i+6]) + LOGIT_W'(prod_r[g][8*i+7]);
      end
    end
    for (int c = 0; c < MAX_C; c++) begin
      chan_r[c] <= ACC_W'(prod_r[0][c]) + ACC_W'(prod_r[2][c])
          + ((ACC_W'(prod_r[1][c]) + ACC_W'(prod_r[3][c])) <<< 8);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      qk_2r <= 1'b0;
      av_2r <= 1'b0;
    end else begin
      qk_2r <= qk_1r;
      av_2r <= av_1r;
    end
  end

  always_ff @(posedge i_clk) begin
    first_2r <= first_1r;
    last_2r  <= last_1r;
  end

  // Stage 3: tap the tree at the head width
  logic signed [GROUPS-1:0][MAX_H-1:0][LOGIT_W-1:0] tap;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int h = 0; h < MAX_H; h++) begin
        case (i_d_log2)
          3'd2:    tap[g][h] = level2_r[g][h];
          3'd3:    tap[g][h] = level3_r[g][h];
          3'd4:    tap[g][h] = (h < 4) ? level3_r[g][2*h] + level3_r[g][2*h+1] : '0;
          3'd5: begin
            tap[g][h] = '0;
            if (h < 2) begin
              tap[g][h] = level3_r[g][4*h] + level3_r[g][4*h+1] + level3_r[g][4*h+2]
                  + level3_r[g][4*h+3];
            end
          end
          default: begin
            tap[g][h] = '0;
            if (h == 0) begin
              for (int i = 0; i < 8; i++) tap[g][h] = tap[g][h] + level3_r[g][i];
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_logit <= tap;
  end

  // Accumulate, and hand the sums over after the last beat
  logic signed [MAX_C-1:0][ACC_W-1:0] acc_r;

  always_ff @(posedge i_clk) begin
    if (av_2r) begin
      for (int c = 0; c < MAX_C; c++) acc_r[c] <= (first_2r ? '0 : acc_r[c]) + chan_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_qk_valid <= 1'b0;
      o_av_valid <= 1'b0;
    end else begin
      o_qk_valid <= qk_2r;
      o_av_valid <= av_2r && last_2r;
    end
  end

  assign o_acc = acc_r;

`ifndef SYNTHESIS
  a_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_qk_valid && i_av_valid));
`endif

endmodule
