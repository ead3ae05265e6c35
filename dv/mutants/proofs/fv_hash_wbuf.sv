// Write buffer room of the hash insert pipeline

module fv_hash_wbuf
  import ty_pta_pkg::*;
  import ty_hash_pkg::*;
(
  input logic                            i_clk,
  input logic                            i_rst_n,
  input logic                            i_flush,
  input logic                            i_clear,
  input logic                            i_req_valid,
  input hash_req_t                       i_req,
  input logic                            i_rsp_ready,
  input bucket_t     [RAMS-1:0]          i_ram_rdata,
  input logic        [HASH_BUCKETS-1:0]  i_written,
  input hash_entry_t [HASH_STASH-1:0]    i_stash,
  input logic        [STASH_CNT_W-1:0]   i_stash_used
);

  localparam int unsigned WBUF_DEPTH = 16;

  logic                    req_ready;
  logic                    rsp_valid;
  logic      [COUNT_W-1:0] rsp_data;
  logic                    full;
  logic                    evt_stall;
  logic                    idle;
  logic      [RAMS-1:0]    ram_en;
  logic      [RAMS-1:0]    ram_we;
  ram_addr_t [RAMS-1:0]    ram_addr;
  bucket_t   [RAMS-1:0]    ram_wdata;
  logic                    mark_valid;
  bucket_idx_t             mark_bucket;
  logic                    stash_we;
  logic      [STASH_W-1:0] stash_idx;
  hash_entry_t             stash_wdata;
  logic                    stash_alloc;
  logic                    new_voxel;

  ty_hash_insert #(
    .WBUF_DEPTH(WBUF_DEPTH)
  ) u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (i_flush),
    .i_clear      (i_clear),
    .i_req_valid  (i_req_valid),
    .o_req_ready  (req_ready),
    .i_req        (i_req),
    .o_rsp_valid  (rsp_valid),
    .i_rsp_ready  (i_rsp_ready),
    .o_rsp_data   (rsp_data),
    .o_full       (full),
    .o_evt_stall  (evt_stall),
    .o_idle       (idle),
    .o_ram_en     (ram_en),
    .o_ram_we     (ram_we),
    .o_ram_addr   (ram_addr),
    .o_ram_wdata  (ram_wdata),
    .i_ram_rdata  (i_ram_rdata),
    .i_written    (i_written),
    .o_mark_valid (mark_valid),
    .o_mark_bucket(mark_bucket),
    .i_stash      (i_stash),
    .i_stash_used (i_stash_used),
    .o_stash_we   (stash_we),
    .o_stash_idx  (stash_idx),
    .o_stash_wdata(stash_wdata),
    .o_stash_alloc(stash_alloc),
    .o_new_voxel  (new_voxel)
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

  // Entries held or on the way to the buffer
  logic [5:0] held;

  always_comb begin
    held = 6'(u_dut.q_valid_r) + 6'(u_dut.a_valid_r) + 6'(u_dut.b1_valid_r) +
           6'(u_dut.b2_valid_r) + 6'(u_dut.c_valid_r);
    for (int i = 0; i < WBUF_DEPTH; i++) held += 6'(u_dut.wb_valid_r[i]);
  end

  // A request is taken only when every held entry and it fit the buffer, so stage C
  // always finds a matching or a free entry
  always_ff @(posedge i_clk) begin
    if (past_valid && i_rst_n) begin
      assert (held <= 6'(WBUF_DEPTH));
      assert (!u_dut.ready_r || held < 6'(WBUF_DEPTH));
      assert (!u_dut.c_valid_r || (|u_dut.wb_match) || !(&u_dut.wb_valid_r));
    end
  end

endmodule
