// Hash stash in flops

module ty_hash_stash
  import ty_pta_pkg::*;
  import ty_hash_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Insert pipeline
    input logic                      i_we,
    input logic        [STASH_W-1:0] i_idx,
    input hash_entry_t               i_wdata,
    input logic                      i_alloc,

    // Allocation walk
    input logic                i_base_we,
    input logic  [STASH_W-1:0] i_base_idx,
    input page_t               i_base,

    output hash_entry_t [ HASH_STASH-1:0] o_entries,
    output logic        [STASH_CNT_W-1:0] o_used
);

  hash_entry_t [HASH_STASH-1:0] entry_r;
  logic [STASH_CNT_W-1:0] used_r;

  // Entries fill in order and are never removed, so the count marks the valid ones
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      used_r <= '0;
    end else if (i_alloc) begin
      used_r <= used_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_we) entry_r[i_idx] <= i_wdata;
    if (i_base_we) entry_r[i_base_idx].base <= i_base;
  end

  always_comb begin
    for (int s = 0; s < HASH_STASH; s++) begin
      o_entries[s] = entry_r[s];
      o_entries[s].valid = (STASH_CNT_W'(s) < used_r);
    end
  end

  assign o_used = used_r;

`ifndef SYNTHESIS
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> used_r < STASH_CNT_W'(HASH_STASH));

  a_alloc_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> i_we && (STASH_CNT_W'(i_idx) == used_r));

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_we && i_base_we));
`endif

endmodule
