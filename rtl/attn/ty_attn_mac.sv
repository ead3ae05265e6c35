// MAC lanes, logit tree and value accumulators

module ty_attn_mac
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_flush,
    input logic [2:0] i_d_log2,

    // Q.K, four keys
    input  logic                                        i_qk_valid,
    input  qk_tag_t                                     i_qk_tag,
    input  logic    [        MAX_C-1:0][      7:0]      i_q,
    input  logic    [GATHER_POINTS-1:0][MAX_C-1:0][7:0] i_k,
    output logic                                        o_qk_valid,
    output qk_tag_t                                     o_qk_tag,
    output logit_t  [GATHER_POINTS-1:0][MAX_H-1:0]      o_logit,

    // A.V, two keys
    input  logic                                         i_av_valid,
    input  logic                                         i_av_first,
    input  logic                                         i_av_last,
    input  logic [ROW_KEYS-1:0][MAX_H-1:0][WEIGHT_W-1:0] i_w,
    input  logic [ROW_KEYS-1:0][MAX_C-1:0][         7:0] i_v,
    output logic                                         o_av_valid,
    output logic [   MAX_C-1:0][ACC_W-1:0]               o_acc
);

  localparam int unsigned PROD_W = 17;
  localparam int unsigned GROUPS = MAC_LANES / MAX_C;
  localparam int unsigned S4 = MAX_C / 4;
  localparam int unsigned S16 = MAX_C / 16;
  localparam int unsigned HEAD_W = $clog2(MAX_H);
  localparam int unsigned HALF_W = ACC_W / 2;
  localparam int unsigned TAP_4 = 0;
  localparam int unsigned TAP_8 = 1;
  localparam int unsigned TAP_16 = 2;
  localparam int unsigned TAP_32 = 3;
  localparam int unsigned TAP_64 = 4;
  localparam int unsigned TAPS = 5;

  typedef logic signed [PROD_W-1:0] prod_t;

  // Lane operands: a is 9-bit signed, b is 8-bit signed
  logic [GROUPS-1:0][MAX_C-1:0][8:0] op_a;
  logic [GROUPS-1:0][MAX_C-1:0][7:0] op_b;

  // Wrap the head index of padding channels past C, so that no read passes the
  // last head. Their sums are cleared before the results leave.
  always_comb begin
    logic [HEAD_W-1:0] head;

    for (int g = 0; g < GROUPS; g++) begin
      for (int c = 0; c < MAX_C; c++) begin
        head = HEAD_W'(c >> i_d_log2);
        if (i_av_valid) begin
          op_a[g][c] = {1'b0, i_w[g/2][head][8*(g%2)+:8]};
          op_b[g][c] = i_v[g/2][c];
        end else begin
          op_a[g][c] = {i_q[c][7], i_q[c]};
          op_b[g][c] = i_k[g][c];
        end
      end
    end
  end

  // Stage 0: operands
  logic    [GROUPS-1:0][MAX_C-1:0][8:0] op_a_r;
  logic    [GROUPS-1:0][MAX_C-1:0][7:0] op_b_r;
  logic    [       4:0]                 qk_r;
  logic    [       2:0]                 av_r;
  logic    [       1:0]                 first_r;
  logic    [       2:0]                 last_r;
  qk_tag_t [       4:0]                 tag_r;

  // Load the operands only for an op, so idle lanes hold and do not toggle
  always_ff @(posedge i_clk) begin
    if (i_qk_valid || i_av_valid) begin
      op_a_r <= op_a;
      op_b_r <= op_b;
    end
  end

  // Valid bits and tags of the five stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      qk_r <= '0;
      av_r <= '0;
    end else begin
      qk_r <= {qk_r[3:0], i_qk_valid && !i_av_valid};
      av_r <= {av_r[1:0], i_av_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= {first_r[0], i_av_first};
    last_r  <= {last_r[1:0], i_av_last};
    if (i_qk_valid && !i_av_valid) tag_r[0] <= i_qk_tag;
    for (int i = 1; i < 5; i++) if (qk_r[i-1]) tag_r[i] <= tag_r[i-1];
  end

  // Stage 1: products
  prod_t prod_r[GROUPS][MAX_C];

  always_ff @(posedge i_clk) begin
    if (qk_r[0] || av_r[0]) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int c = 0; c < MAX_C; c++) begin
          prod_r[g][c] <= prod_t'($signed(op_a_r[g][c])) * prod_t'($signed(op_b_r[g][c]));
        end
      end
    end
  end

  // Stage 2: sums of four products, and each channel's byte sum. Each
  // channel takes its own kept copy of the first-beat flag, because a single
  // flop driving every accumulator bit missed the clock after the layout
  // estimate, and synthesis joins copies that are not kept.
  logit_t                  sum4_r       [GROUPS] [S4];
  logic signed [ACC_W-1:0] chan_r       [ MAX_C];
  (* keep *)
  logic        [MAX_C-1:0] chan_first_r;

  always_ff @(posedge i_clk) begin
    if (qk_r[1]) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int i = 0; i < S4; i++) begin
          sum4_r[g][i] <= LOGIT_W'(prod_r[g][4*i]) + LOGIT_W'(prod_r[g][4*i+1])
              + LOGIT_W'(prod_r[g][4*i+2]) + LOGIT_W'(prod_r[g][4*i+3]);
        end
      end
    end
    if (av_r[1]) begin
      for (int c = 0; c < MAX_C; c++) begin
        chan_r[c] <= ACC_W'(prod_r[0][c]) + ACC_W'(prod_r[2][c])
            + (ACC_W'(prod_r[1][c]) <<< 8) + (ACC_W'(prod_r[3][c]) <<< 8);
        chan_first_r[c] <= first_r[1];
      end
    end
  end

  // Stage 3: sums of 8 and 16 channels, and the accumulators. Sums of
  // four channels are held a stage for heads of width 4.
  logit_t              sum4_hold_r [GROUPS] [MAX_H];
  logit_t              sum8_r      [GROUPS] [ S4/2];
  logit_t              sum16_r     [GROUPS] [  S16];
  logic   [HALF_W-1:0] acc_lo_r    [ MAX_C];
  logic   [HALF_W-1:0] acc_hi_r    [ MAX_C];
  logic   [ MAX_C-1:0] acc_carry_r;

  always_ff @(posedge i_clk) begin
    if (qk_r[2]) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int h = 0; h < MAX_H; h++) sum4_hold_r[g][h] <= sum4_r[g][h];
        for (int i = 0; i < S4 / 2; i++) sum8_r[g][i] <= sum4_r[g][2*i] + sum4_r[g][2*i+1];
        for (int i = 0; i < S16; i++) begin
          sum16_r[g][i] <= sum4_r[g][4*i] + sum4_r[g][4*i+1] + sum4_r[g][4*i+2] + sum4_r[g][4*i+3];
        end
      end
    end
  end

  // Keep each accumulator as two halves with the carry between them
  // registered, to halve the add behind the first-beat clear. The upper half
  // takes the carry on the next beat, and the output adds the last one.
  always_ff @(posedge i_clk) begin
    if (av_r[2]) begin
      for (int c = 0; c < MAX_C; c++) begin
        logic [HALF_W:0] low;
        low = {1'b0, chan_first_r[c] ? HALF_W'(0) : acc_lo_r[c]} + {1'b0, chan_r[c][HALF_W-1:0]};
        acc_lo_r[c] <= low[HALF_W-1:0];
        acc_carry_r[c] <= low[HALF_W];
        acc_hi_r[c]    <= (chan_first_r[c] ? HALF_W'(0) : acc_hi_r[c] + HALF_W'(acc_carry_r[c]))
            + chan_r[c][ACC_W-1:HALF_W];
      end
    end
  end

  // Decode the head width into a one-hot tap select for each group and
  // head. The copies are kept, because synthesis joins equal flops and the
  // head width alone drove every tap of the tree. The width is fixed for a
  // job, and its first Q.K op issues cycles after the start that loads it.
  (* keep *)
  logic [TAPS-1:0] tap_sel_r[GROUPS][MAX_H];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int h = 0; h < MAX_H; h++) begin
        tap_sel_r[g][h] <= '0;
        case (i_d_log2)
          3'd2: tap_sel_r[g][h][TAP_4] <= 1'b1;
          3'd3: tap_sel_r[g][h][TAP_8] <= 1'b1;
          3'd4: tap_sel_r[g][h][TAP_16] <= (h < 4);
          3'd5: tap_sel_r[g][h][TAP_32] <= (h < 2);
          default: tap_sel_r[g][h][TAP_64] <= (h == 0);
        endcase
      end
    end
  end

  // Stage 4: sums of 32 and 64 channels, tapped at the head width
  logit_t [GATHER_POINTS-1:0][MAX_H-1:0] tap;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int h = 0; h < MAX_H; h++) begin
        logit_t sum32;
        logit_t sum64;
        sum32 = '0;
        sum64 = '0;
        if (h < S16 / 2) sum32 = sum16_r[g][2*h] + sum16_r[g][2*h+1];
        if (h == 0) sum64 = sum16_r[g][0] + sum16_r[g][1] + sum16_r[g][2] + sum16_r[g][3];
        tap[g][h] = ({LOGIT_W{tap_sel_r[g][h][TAP_4]}} & sum4_hold_r[g][h])
            | ({LOGIT_W{tap_sel_r[g][h][TAP_8]}} & sum8_r[g][h])
            | ({LOGIT_W{tap_sel_r[g][h][TAP_32]}} & sum32)
            | ({LOGIT_W{tap_sel_r[g][h][TAP_64]}} & sum64);
        if (h < S16) tap[g][h] = tap[g][h] | ({LOGIT_W{tap_sel_r[g][h][TAP_16]}} & sum16_r[g][h]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (qk_r[3]) o_logit <= tap;
  end

  assign o_qk_valid = qk_r[4];
  assign o_qk_tag   = tag_r[4];

  // Accumulators hold their sums in the cycle after the last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) o_av_valid <= 1'b0;
    else o_av_valid <= av_r[2] && last_r[2];
  end

  always_comb begin
    for (int c = 0; c < MAX_C; c++) o_acc[c] = {acc_hi_r[c] + HALF_W'(acc_carry_r[c]), acc_lo_r[c]};
  end

`ifndef SYNTHESIS
  a_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_qk_valid && i_av_valid));
  // The tap selects were decoded from the head width of the cycle before
  a_tap_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) qk_r[3] |-> $stable(
      i_d_log2
  ));
`endif

endmodule
