// Peak matched filter

module ty_lhr_peak_filter
  import ty_lhr_pkg::*;
  import ty_lhr_peak_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_advance,

    input logic [TAPS-1:0][WEIGHT_W-1:0] i_weight,

    input logic               i_shift,
    input tag_t               i_tag,
    input logic [COUNT_W-1:0] i_count,

    output logic  o_valid,
    output cand_t o_cand
);

  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(BINS - 1);

  // Delay line, newest entry at the top tap
  logic  [   COUNT_W-1:0] count_r         [TAPS];
  tag_t                   tag_r           [TAPS];
  logic                   line_new_r;

  // Products
  logic  [ PRODUCT_W-1:0] product_r       [TAPS];
  logic  [      TAPS-1:0] mask;
  logic  [      TAPS-1:0] mask_r;
  logic                   edge_low;
  logic                   edge_high;
  logic                   edge_low_r;
  logic                   edge_high_r;
  logic                   product_valid_r;
  tag_t                   product_tag_r;
  logic  [   COUNT_W-1:0] product_count_r;

  // Partial sums
  logic  [HALF_SUM_W-1:0] low_sum;
  logic  [HALF_SUM_W-1:0] high_sum;
  logic  [HALF_SUM_W-1:0] edge_low_sum;
  logic  [HALF_SUM_W-1:0] edge_high_sum;
  logic  [HALF_SUM_W-1:0] low_sum_r;
  logic  [HALF_SUM_W-1:0] high_sum_r;
  logic  [HALF_SUM_W-1:0] edge_sum_r;
  logic                   sum_valid_r;
  tag_t                   sum_tag_r;
  logic  [   COUNT_W-1:0] sum_count_r;

  // Filtered values of the window centre and of a channel edge
  logic  [    FILT_W-1:0] centre_r;
  logic  [    FILT_W-1:0] edge_r;
  logic                   filt_valid_r;
  tag_t                   filt_tag_r;
  logic  [   COUNT_W-1:0] filt_count_r;

  // Window history and the candidate
  logic  [    FILT_W-1:0] centre_d1_r;
  logic  [    FILT_W-1:0] centre_d2_r;
  logic  [    FILT_W-1:0] edge_d1_r;
  logic  [    FILT_W-1:0] edge_d2_r;
  logic                   cand_valid_r;
  cand_t                  cand_r;

  // Shift the line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int tap = 0; tap < TAPS; tap++) tag_r[tap] <= '0;
      line_new_r <= 1'b0;
    end else if (i_advance) begin
      if (i_shift) begin
        for (int tap = 0; tap < TAPS - 1; tap++) tag_r[tap] <= tag_r[tap+1];
        tag_r[TAPS-1] <= i_tag;
      end
      line_new_r <= i_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && i_shift) begin
      for (int tap = 0; tap < TAPS - 1; tap++) count_r[tap] <= count_r[tap+1];
      count_r[TAPS-1] <= i_count;
    end
  end

  // Mask taps outside the centre bin's channel by its position
  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      if (tap < TAP_HALF) mask[tap] = tag_r[TAP_HALF].bin >= BIN_W'(TAP_HALF - tap);
      else if (tap > TAP_HALF) mask[tap] = tag_r[TAP_HALF].bin <= BIN_W'(BINS - 1 + TAP_HALF - tap);
      else mask[tap] = 1'b1;
    end
  end

  // The low taps alone give f[1024] when they end a channel, the high taps alone f[-1]
  // when they start one. The two never hold in one window, because a pass ends with bubbles.
  assign edge_low  = tag_r[TAP_HALF-1].valid && (tag_r[TAP_HALF-1].bin == LAST_BIN);
  assign edge_high = tag_r[TAP_HALF+1].valid && (tag_r[TAP_HALF+1].bin == '0);

  // Multiply each tap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      product_valid_r <= 1'b0;
    end else if (i_advance) begin
      product_valid_r <= line_new_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        product_r[tap] <= PRODUCT_W'(i_weight[tap]) * PRODUCT_W'(count_r[tap]);
      end
      mask_r          <= mask;
      edge_low_r      <= edge_low;
      edge_high_r     <= edge_high;
      product_tag_r   <= tag_r[TAP_HALF-1];
      product_count_r <= count_r[TAP_HALF-1];
    end
  end

  // Add each half of the window
  always_comb begin
    low_sum       = '0;
    high_sum      = '0;
    edge_low_sum  = '0;
    edge_high_sum = '0;
    for (int tap = 0; tap <= TAP_HALF; tap++) begin
      if (mask_r[tap]) low_sum = low_sum + HALF_SUM_W'(product_r[tap]);
    end
    for (int tap = TAP_HALF + 1; tap < TAPS; tap++) begin
      if (mask_r[tap]) high_sum = high_sum + HALF_SUM_W'(product_r[tap]);
      edge_high_sum = edge_high_sum + HALF_SUM_W'(product_r[tap]);
    end
    for (int tap = 0; tap < TAP_HALF; tap++) begin
      edge_low_sum = edge_low_sum + HALF_SUM_W'(product_r[tap]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sum_valid_r <= 1'b0;
    end else if (i_advance) begin
      sum_valid_r <= product_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      low_sum_r   <= low_sum;
      high_sum_r  <= high_sum;
      edge_sum_r  <= edge_high_r ? edge_high_sum : (edge_low_r ? edge_low_sum : '0);
      sum_tag_r   <= product_tag_r;
      sum_count_r <= product_count_r;
    end
  end

  // Finish the centre sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      filt_valid_r <= 1'b0;
    end else if (i_advance) begin
      filt_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      centre_r     <= FILT_W'(low_sum_r) + FILT_W'(high_sum_r);
      edge_r       <= FILT_W'(edge_sum_r);
      filt_tag_r   <= sum_tag_r;
      filt_count_r <= sum_count_r;
    end
  end

  // Form the candidate of the bin one behind the centre. Its own value is the previous
  // centre, and its neighbours come from the edge sums at the ends of a channel.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cand_valid_r <= 1'b0;
    end else if (i_advance) begin
      cand_valid_r <= filt_valid_r && filt_tag_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && filt_valid_r) begin
      centre_d1_r    <= centre_r;
      centre_d2_r    <= centre_d1_r;
      edge_d1_r      <= edge_r;
      edge_d2_r      <= edge_d1_r;
      cand_r.channel <= filt_tag_r.channel;
      cand_r.bin     <= filt_tag_r.bin;
      cand_r.count   <= filt_count_r;
      cand_r.f_prev  <= (filt_tag_r.bin == '0) ? edge_d2_r : centre_d2_r;
      cand_r.f_peak  <= centre_d1_r;
      cand_r.f_next  <= (filt_tag_r.bin == LAST_BIN) ? edge_r : centre_r;
    end
  end

  assign o_valid = cand_valid_r;
  assign o_cand  = cand_r;

`ifndef SYNTHESIS
  a_one_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(edge_low && edge_high));
  a_line_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_advance && i_shift && i_tag.valid && tag_r[TAPS-1].valid |->
      {i_tag.channel, i_tag.bin} == {tag_r[TAPS-1].channel, tag_r[TAPS-1].bin} + 1'b1);
`endif

endmodule
