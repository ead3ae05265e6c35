// Allocation walk over the buckets and the stash

module ty_hash_walk
  import ty_pta_pkg::*;
  import ty_hash_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush,
    input logic              i_clear,
    input logic [PAGE_W-1:0] i_pool_pages,

    input  logic               i_walk_start,
    input  logic               i_idle,
    output logic               o_walk_done,
    output logic [TOTAL_W-1:0] o_walk_pages,
    output logic               o_walk_overflow,
    output logic               o_busy,

    // Bucket memories
    output logic      [        RAMS-1:0] o_ram_en,
    output logic      [        RAMS-1:0] o_ram_we,
    output ram_addr_t [        RAMS-1:0] o_ram_addr,
    output bucket_t   [        RAMS-1:0] o_ram_wdata,
    input  bucket_t   [        RAMS-1:0] i_ram_rdata,
    input  logic      [HASH_BUCKETS-1:0] i_written,

    // Stash
    input  hash_entry_t [HASH_STASH-1:0] i_stash,
    output logic                         o_stash_we,
    output logic        [   STASH_W-1:0] o_stash_idx,
    output page_t                        o_stash_base
);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_WAIT,
    WALK_ROWS,
    WALK_FINISH,
    WALK_STASH
  } walk_state_e;

  typedef logic [CHAIN_W-1:0] chain_t;
  typedef logic [TOTAL_W-1:0] total_t;

  walk_state_e state_r;
  walk_state_e state_nxt;
  bucket_idx_t bucket_r;
  logic [STASH_W-1:0] stash_idx_r;
  total_t total_r;
  logic done_r;
  logic overflow_r;
  logic clear;
  logic issue;

  assign clear = i_flush || i_clear;
  assign issue = (state_r == WALK_ROWS);

  // Row pipeline: select, pages, prefix, bases, write-back
  logic        [          4:0] stage_valid_r;
  bucket_idx_t [          4:0] stage_bucket_r;
  logic        [          4:0] stage_written_r;
  bucket_t     [          4:1] stage_data_r;
  chain_t      [HASH_WAYS-1:0] pages_r;
  total_t      [HASH_WAYS-1:0] prefix_r;
  total_t                      row_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[3:0], issue};
    end
  end

  // Read one bucket a cycle
  always_ff @(posedge i_clk) begin
    stage_bucket_r[0]  <= bucket_r;
    stage_written_r[0] <= i_written[bucket_r];
    for (int s = 1; s < 5; s++) begin
      stage_bucket_r[s]  <= stage_bucket_r[s-1];
      stage_written_r[s] <= stage_written_r[s-1];
    end
  end

  // Select the read data and drop unwritten buckets
  always_ff @(posedge i_clk) begin
    stage_data_r[1] <= stage_written_r[0] ? i_ram_rdata[ram_of(stage_bucket_r[0])] : '0;
  end

  // Count pages of each way
  always_ff @(posedge i_clk) begin
    stage_data_r[2] <= stage_data_r[1];
    for (int w = 0; w < HASH_WAYS; w++) begin
      pages_r[w] <= stage_data_r[1][w].valid ? pages_of(stage_data_r[1][w].count) : '0;
    end
  end

  // Prefix sums inside the bucket
  always_ff @(posedge i_clk) begin
    stage_data_r[3] <= stage_data_r[2];
    prefix_r[0] <= '0;
    prefix_r[1] <= total_t'(pages_r[0]);
    prefix_r[2] <= total_t'(pages_r[0]) + total_t'(pages_r[1]);
    prefix_r[3] <= total_t'(pages_r[0]) + total_t'(pages_r[1]) + total_t'(pages_r[2]);
    row_sum_r <= total_t'(pages_r[0]) + total_t'(pages_r[1]) +
        (total_t'(pages_r[2]) + total_t'(pages_r[3]));
  end

  // Base pages from the running total
  always_ff @(posedge i_clk) begin
    stage_data_r[4] <= stage_data_r[3];
    for (int w = 0; w < HASH_WAYS; w++) begin
      if (stage_data_r[3][w].valid) stage_data_r[4][w].base <= page_t'(total_r + prefix_r[w]);
    end
  end

  // Stash bases after every row
  chain_t stash_pages;

  assign stash_pages = pages_of(i_stash[stash_idx_r].count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      total_r <= '0;
    end else if (state_r == WALK_WAIT) begin
      total_r <= '0;
    end else if (stage_valid_r[3]) begin
      total_r <= total_r + row_sum_r;
    end else if (state_r == WALK_STASH && i_stash[stash_idx_r].valid) begin
      total_r <= total_r + total_t'(stash_pages);
    end
  end

  assign o_stash_we   = (state_r == WALK_STASH) && i_stash[stash_idx_r].valid;
  assign o_stash_idx  = stash_idx_r;
  assign o_stash_base = page_t'(total_r);

  // Memory ports: the write-back lags the read by five buckets, so never meets it
  always_comb begin
    o_ram_en   = '0;
    o_ram_we   = '0;
    o_ram_addr = '0;
    for (int r = 0; r < RAMS; r++) o_ram_wdata[r] = '0;
    if (issue) begin
      o_ram_en[ram_of(bucket_r)]   = 1'b1;
      o_ram_addr[ram_of(bucket_r)] = addr_of(bucket_r);
    end
    if (stage_valid_r[4] && stage_written_r[4]) begin
      o_ram_en[ram_of(stage_bucket_r[4])]    = 1'b1;
      o_ram_we[ram_of(stage_bucket_r[4])]    = 1'b1;
      o_ram_addr[ram_of(stage_bucket_r[4])]  = addr_of(stage_bucket_r[4]);
      o_ram_wdata[ram_of(stage_bucket_r[4])] = stage_data_r[4];
    end
  end

  // Sequence
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      WALK_IDLE:   if (i_walk_start) state_nxt = WALK_WAIT;
      WALK_WAIT:   if (i_idle) state_nxt = WALK_ROWS;
      WALK_ROWS:   if (bucket_r == '1) state_nxt = WALK_FINISH;
      WALK_FINISH: if (stage_valid_r == '0) state_nxt = WALK_STASH;
      WALK_STASH:  if (stash_idx_r == '1) state_nxt = WALK_IDLE;
      default:     state_nxt = WALK_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      state_r     <= WALK_IDLE;
      bucket_r    <= '0;
      stash_idx_r <= '0;
      done_r      <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= (state_r == WALK_STASH) && (state_nxt == WALK_IDLE);
      if (state_r == WALK_WAIT) bucket_r <= '0;
      else if (issue) bucket_r <= bucket_r + 1'b1;
      if (state_r == WALK_STASH) stash_idx_r <= stash_idx_r + 1'b1;
      else stash_idx_r <= '0;
    end
  end

  // Result, held until the next walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      overflow_r   <= 1'b0;
      o_walk_pages <= '0;
    end else if ((state_r == WALK_STASH) && (state_nxt == WALK_IDLE)) begin
      o_walk_pages <= total_r + ((o_stash_we) ? total_t'(stash_pages) : '0);
      overflow_r   <= (total_r + ((o_stash_we) ? total_t'(stash_pages) : '0)) >
          total_t'(i_pool_pages);
    end
  end

  assign o_walk_done     = done_r;
  assign o_walk_overflow = overflow_r;
  assign o_busy          = (state_r != WALK_IDLE);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_start |-> state_r == WALK_IDLE);

  a_no_read_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && stage_valid_r[4] && stage_written_r[4] |->
      ram_of(
      bucket_r
  ) != ram_of(
      stage_bucket_r[4]
  ));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_done |=> !o_walk_done);

  // The insert pipeline and its write buffer stay empty while buckets are read
  a_insert_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) issue |-> i_idle);
`endif

endmodule
