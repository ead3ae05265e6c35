// Softmax pass 4: w = min(0xFFFF, round(p R 2^16)) and the weight sums

module ty_attn_sm_weight
  import ty_pta_pkg::*;
  import ty_attn_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_flush,
    input logic [1:0] i_h_log2,

    input  logic     i_row_valid,
    input  sm_frow_t i_row,
    output logic     o_row_pop,
    input  logic     i_recip_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The row count is only needed by pass 3
    input  sm_head_t i_recip,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_recip_pop,

    output logic       o_row_valid,
    output sm_wrow_t   o_row,
    input  logic       i_row_pop,
    output logic       o_wsum_valid,
    output sm_wsum_t   o_wsum,
    input  logic       i_wsum_pop,
    output logic       o_start,
    output query_idx_t o_start_qidx
);

  localparam int unsigned W_AT = 5;
  localparam int unsigned ROW_CNT_W = $clog2(WEIGHT_DEPTH + 1);
  localparam int unsigned QRY_CNT_W = $clog2(SM_QUERIES + 1);
  localparam int unsigned PROD_W = 48;
  localparam int unsigned SHIFT_W = 9;
  localparam int unsigned AMOUNT_W = $clog2(PROD_W);
  // p R 2^16 is the mantissa product times 2^(ep + er - 284)
  localparam logic [SHIFT_W-1:0] SHIFT_BASE = 9'd284;
  localparam logic [SHIFT_W-1:0] SHIFT_ZERO = 9'd49;
  // Partial products of 12 by 8 bits keep the fan-out of each operand bit low
  localparam int unsigned COL_W = 12;
  localparam int unsigned ROW_W = 8;
  localparam int unsigned MUL_COLS = 2;
  localparam int unsigned MUL_ROWS = 3;
  localparam int unsigned PART_W = COL_W + ROW_W;
  // The product is summed by columns first and then across, to keep each stage's adder short
  localparam int unsigned COLSUM_W = PART_W + ROW_W * (MUL_ROWS - 1);

  typedef struct packed {
    logic                first;
    logic                last;
    query_idx_t          qidx;
    logic [ROW_KEYS-1:0] key_valid;
    logic [SM_LANES-1:0] lane_ok;
  } ctl_t;

  // Issue, one row a cycle once the reciprocal is known
  logic                 first_r;
  logic [ROW_CNT_W-1:0] rows_used_r;
  logic [QRY_CNT_W-1:0] wsum_used_r;
  logic                 issue;
  ctl_t                 ctl;

  assign issue = i_row_valid && i_recip_valid && rows_used_r < ROW_CNT_W'(WEIGHT_DEPTH)
      && (!first_r || wsum_used_r < QRY_CNT_W'(SM_QUERIES));
  assign o_row_pop = issue;
  assign o_recip_pop = issue && i_row.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) first_r <= 1'b1;
    else if (issue) first_r <= i_row.last;
  end

  always_comb begin
    ctl.first     = first_r;
    ctl.last      = i_row.last;
    ctl.qidx      = i_recip.qidx;
    ctl.key_valid = i_row.key_valid;
    for (int l = 0; l < SM_LANES; l++) begin
      ctl.lane_ok[l] = i_row.key_valid[l/MAX_H] && ((l % MAX_H) < (1 << i_h_log2));
    end
  end

  logic [W_AT-1:0] valid_r;
  ctl_t            ctl_r   [W_AT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[W_AT-2:0], issue};
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid) ctl_r[0] <= ctl;
    for (int i = 1; i < W_AT; i++) if (valid_r[i-1]) ctl_r[i] <= ctl_r[i-1];
  end

  // Stage 1: operands
  fp32_t [SM_LANES-1:0] prob_r;
  // Kept, so that the two keys of a head do not share one flop
  (* keep *)
  fp32_t [SM_LANES-1:0] recip_r;

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      prob_r <= i_row.value;
      for (int l = 0; l < SM_LANES; l++) recip_r[l] <= i_recip.value[l%MAX_H];
    end
  end

  // Stage 2: mantissa partial products and the shift
  logic [SM_LANES-1:0][MUL_ROWS-1:0][MUL_COLS-1:0][PART_W-1:0] part_r;
  logic [SM_LANES-1:0][ SHIFT_W-1:0]                           shift_r;
  logic [SM_LANES-1:0]                                         zero_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      for (int l = 0; l < SM_LANES; l++) begin
        logic [23:0] man_p;
        logic [23:0] man_r;
        man_p = {1'b1, prob_r[l][22:0]};
        man_r = {1'b1, recip_r[l][22:0]};
        for (int j = 0; j < MUL_ROWS; j++) begin
          for (int i = 0; i < MUL_COLS; i++) begin
            part_r[l][j][i] <= man_p[COL_W*i+:COL_W] * man_r[ROW_W*j+:ROW_W];
          end
        end
        shift_r[l] <= SHIFT_BASE - SHIFT_W'(prob_r[l][30:23]) - SHIFT_W'(recip_r[l][30:23]);
        zero_r[l]  <= (prob_r[l][30:23] == '0) || !ctl_r[0].lane_ok[l];
      end
    end
  end

  // Stage 3: sum each column of partial products
  logic [SM_LANES-1:0][MUL_COLS-1:0][COLSUM_W-1:0] colsum_r;
  logic [SM_LANES-1:0][ SHIFT_W-1:0]               shift_2r;
  logic [SM_LANES-1:0]                             zero_2r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      for (int l = 0; l < SM_LANES; l++) begin
        for (int i = 0; i < MUL_COLS; i++) begin
          logic [COLSUM_W-1:0] column;
          column = '0;
          for (int j = 0; j < MUL_ROWS; j++) begin
            column = column + (COLSUM_W'(part_r[l][j][i]) << (ROW_W * j));
          end
          colsum_r[l][i] <= column;
        end
      end
      shift_2r <= shift_r;
      zero_2r  <= zero_r;
    end
  end

  // Stage 4: product, and the shift one less with its sticky mask. A shift
  // of 0 reads past the product and rounds to 0, so it counts as zero.
  logic [SM_LANES-1:0][  PROD_W-1:0] prod_r;
  logic [SM_LANES-1:0][AMOUNT_W-1:0] amount_3r;
  logic [SM_LANES-1:0][  PROD_W-1:0] mask_3r;
  logic [SM_LANES-1:0]               zero_3r;

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      for (int l = 0; l < SM_LANES; l++) begin
        logic [  PROD_W-1:0] product;
        logic [AMOUNT_W-1:0] amount;
        product = '0;
        for (int i = 0; i < MUL_COLS; i++) begin
          product = product + (PROD_W'(colsum_r[l][i]) << (COL_W * i));
        end
        amount = AMOUNT_W'(shift_2r[l] - 1'b1);
        prod_r[l]    <= product;
        amount_3r[l] <= amount;
        mask_3r[l]   <= (PROD_W'(1) << amount) - 1'b1;
        zero_3r[l]   <= zero_2r[l] || shift_2r[l] >= SHIFT_ZERO || shift_2r[l] == '0;
      end
    end
  end

  // Stage 5: round once to nearest even, saturate
  logic [SM_LANES-1:0][WEIGHT_W-1:0] weight_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      for (int l = 0; l < SM_LANES; l++) begin
        logic [PROD_W:0] kept;
        logic            sticky;
        logic [    17:0] rounded;
        kept    = {1'b0, prod_r[l]} >> amount_3r[l];
        sticky  = (prod_r[l] & mask_3r[l]) != '0;
        rounded = 18'(kept >> 1) + 18'(kept[0] && (sticky || kept[1]));
        if (zero_3r[l]) weight_r[l] <= '0;
        else if (rounded > 18'hffff) weight_r[l] <= 16'hffff;
        else weight_r[l] <= rounded[WEIGHT_W-1:0];
      end
    end
  end

  // Rows of weights for A.V
  // verilator lint_off UNUSEDSIGNAL
  // Lane masks are not needed past the rounding
  ctl_t     tail;
  // verilator lint_on UNUSEDSIGNAL
  logic     tail_valid;
  sm_wrow_t row_out;

  assign tail = ctl_r[W_AT-1];
  assign tail_valid = valid_r[W_AT-1];

  always_comb begin
    row_out.last      = tail.last;
    row_out.key_valid = tail.key_valid;
    row_out.weight    = weight_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rows_used_r <= '0;
    end else begin
      rows_used_r <= rows_used_r + ROW_CNT_W'(issue) - ROW_CNT_W'(o_row_valid && i_row_pop);
    end
  end

  ty_fifo_2p #(
      .DATA_W($bits(sm_wrow_t)),
      .DEPTH (WEIGHT_DEPTH)
  ) u_rows (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(tail_valid),
      // verilator lint_off PINCONNECTEMPTY
      // Room is reserved ahead by counts of rows or queries
      .o_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .i_data (row_out),
      .o_valid(o_row_valid),
      .i_ready(i_row_pop),
      .o_data (o_row),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy is not needed
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Weight sums of each head
  logic     [MAX_H-1:0][WSUM_W-1:0] wsum_r;
  logic     [MAX_H-1:0][WSUM_W-1:0] wsum;
  sm_wsum_t                         result;

  always_comb begin
    for (int h = 0; h < MAX_H; h++) begin
      wsum[h] = (tail.first ? '0 : wsum_r[h]) + WSUM_W'(weight_r[h]) + WSUM_W'(weight_r[MAX_H+h]);
    end
    result.qidx = tail.qidx;
    result.wsum = wsum;
  end

  always_ff @(posedge i_clk) begin
    if (tail_valid) wsum_r <= wsum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wsum_used_r <= '0;
    end else begin
      wsum_used_r <= wsum_used_r + QRY_CNT_W'(issue && first_r)
          - QRY_CNT_W'(o_wsum_valid && i_wsum_pop);
    end
  end

  ty_fifo #(
      .DATA_W($bits(sm_wsum_t)),
      .DEPTH (SM_QUERIES)
  ) u_wsums (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(tail_valid && tail.last),
      // verilator lint_off PINCONNECTEMPTY
      // Room is reserved ahead by counts of rows or queries
      .o_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .i_data (result),
      .o_valid(o_wsum_valid),
      .i_ready(i_wsum_pop),
      .o_data (o_wsum),
      // verilator lint_off PINCONNECTEMPTY
      // Occupancy is not needed
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Announce a query as its first row issues, so its values can be fetched
  // while the weights are formed
  assign o_start      = issue && first_r;
  assign o_start_qidx = i_recip.qidx;

`ifndef SYNTHESIS
  a_row_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    rows_used_r <= ROW_CNT_W'(WEIGHT_DEPTH));
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    valid_r[2] && !zero_2r[0] |-> shift_2r[0] > 9'd1);
`endif

endmodule
