// Build-side insert and placement lookup pipeline

module ty_hash_insert
  import ty_pta_pkg::*;
  import ty_hash_pkg::*;
#(
    parameter int unsigned WBUF_DEPTH = 16,
    parameter int unsigned RSP_DEPTH  = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_clear,

    // Requests and responses
    input  logic                    i_req_valid,
    output logic                    o_req_ready,
    input  hash_req_t               i_req,
    output logic                    o_rsp_valid,
    input  logic                    i_rsp_ready,
    output logic      [COUNT_W-1:0] o_rsp_data,
    output logic                    o_full,
    output logic                    o_evt_stall,
    output logic                    o_idle,

    // Bucket memories
    output logic      [RAMS-1:0] o_ram_en,
    output logic      [RAMS-1:0] o_ram_we,
    output ram_addr_t [RAMS-1:0] o_ram_addr,
    output bucket_t   [RAMS-1:0] o_ram_wdata,
    input  bucket_t   [RAMS-1:0] i_ram_rdata,

    // Buckets written in this build
    input  logic        [HASH_BUCKETS-1:0] i_written,
    output logic                           o_mark_valid,
    output bucket_idx_t                    o_mark_bucket,

    // Stash
    input  hash_entry_t [ HASH_STASH-1:0] i_stash,
    input  logic        [STASH_CNT_W-1:0] i_stash_used,
    output logic                          o_stash_we,
    output logic        [    STASH_W-1:0] o_stash_idx,
    output hash_entry_t                   o_stash_wdata,
    output logic                          o_stash_alloc,
    output logic                          o_new_voxel
);

  localparam int unsigned WBUF_CNT_W = $clog2(WBUF_DEPTH + 1);
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned STAGE_CNT_W = 3;
  localparam int unsigned PORTS = 2 * HASH_TABLES;

  typedef logic [RAMS-1:0] ram_mask_t;
  typedef logic [$clog2(PORTS)-1:0] port_t;

  // Drain port of a bucket: its table and row bit 0
  function automatic port_t port_of(bucket_idx_t bucket);
    return {table_of(bucket), bucket[0]};
  endfunction

  function automatic port_t port_of_ram(ram_idx_t ram);
    return {table_of_ram(ram), ram[0]};
  endfunction

  function automatic ram_mask_t reads_of(bucket_idx_t [HASH_TABLES-1:0] buckets);
    ram_mask_t mask;
    mask = '0;
    for (int t = 0; t < HASH_TABLES; t++) mask[ram_of(buckets[t])] = 1'b1;
    return mask;
  endfunction

  // Stage Q: request registered, with the memories it reads in the next cycle
  logic                                          q_valid_r;
  hash_op_e                                      q_op_r;
  voxel_key_t                                    q_key_r;
  bucket_idx_t [HASH_TABLES-1:0]                 q_bucket_r;
  ram_mask_t                                     q_reads_r;

  // Stage A: memory read
  logic                                          a_valid_r;
  hash_op_e                                      a_op_r;
  voxel_key_t                                    a_key_r;
  bucket_idx_t [HASH_TABLES-1:0]                 a_bucket_r;

  // Stage B1: read data, merge with the buffer and stage C
  logic                                          b1_valid_r;
  hash_op_e                                      b1_op_r;
  voxel_key_t                                    b1_key_r;
  bucket_idx_t [HASH_TABLES-1:0]                 b1_bucket_r;
  logic        [HASH_TABLES-1:0]                 b1_written_r;

  // Stage B2: compare and update
  logic                                          b2_valid_r;
  hash_op_e                                      b2_op_r;
  voxel_key_t                                    b2_key_r;
  bucket_idx_t [HASH_TABLES-1:0]                 b2_bucket_r;
  bucket_t     [HASH_TABLES-1:0]                 b2_data_r;
  logic        [HASH_TABLES-1:0]                 b2_same_r;

  // Stage C: updated bucket on its way into the buffer
  logic                                          c_valid_r;
  logic                                          c_table_r;
  bucket_idx_t                                   c_bucket_r;
  bucket_t                                       c_data_r;

  // Write buffer and the writes chosen from it last cycle
  logic        [WBUF_DEPTH-1:0]                 wb_valid_r;
  bucket_idx_t [WBUF_DEPTH-1:0]                 wb_bucket_r;
  bucket_t     [WBUF_DEPTH-1:0]                 wb_data_r;
  logic        [     PORTS-1:0]                 dr_valid_r;
  logic        [     PORTS-1:0][WBUF_DEPTH-1:0] dr_pick_r;
  bucket_idx_t [     PORTS-1:0]                 dr_bucket_r;
  bucket_t     [     PORTS-1:0]                 dr_data;

  logic                                          ready_r;
  logic                                          full_r;
  logic                                          full_pulse_r;
  logic                                          stall_r;
  logic                                          clear;
  logic                                          accept;

  assign clear  = i_flush || i_clear;
  assign accept = i_req_valid && ready_r;

  // Stage Q
  bucket_idx_t [HASH_TABLES-1:0] req_bucket;

  always_comb begin
    for (int t = 0; t < HASH_TABLES; t++) req_bucket[t] = bucket_of(i_req.key, t[0]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      q_valid_r <= 1'b0;
      q_reads_r <= '0;
    end else begin
      q_valid_r <= accept;
      q_reads_r <= accept ? reads_of(req_bucket) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      q_op_r     <= i_req.op;
      q_key_r    <= i_req.key;
      q_bucket_r <= req_bucket;
    end
  end

  // Stage A
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= q_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_valid_r) begin
      a_op_r     <= q_op_r;
      a_key_r    <= q_key_r;
      a_bucket_r <= q_bucket_r;
    end
  end

  // Stage B1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      b1_valid_r <= 1'b0;
    end else begin
      b1_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      b1_op_r     <= a_op_r;
      b1_key_r    <= a_key_r;
      b1_bucket_r <= a_bucket_r;
      for (int t = 0; t < HASH_TABLES; t++) b1_written_r[t] <= i_written[a_bucket_r[t]];
    end
  end

  // Merge: stage C first, then the buffer, the writes in progress, and memory if written
  bucket_t [HASH_TABLES-1:0] b1_merged;

  always_comb begin
    for (int t = 0; t < HASH_TABLES; t++) begin
      b1_merged[t] = b1_written_r[t] ? i_ram_rdata[ram_of(b1_bucket_r[t])] : '0;
      for (int h = 0; h < 2; h++) begin
        if (dr_valid_r[2*t+h] && dr_bucket_r[2*t+h] == b1_bucket_r[t]) begin
          b1_merged[t] = dr_data[2*t+h];
        end
      end
      for (int i = 0; i < WBUF_DEPTH; i++) begin
        if (wb_valid_r[i] && wb_bucket_r[i] == b1_bucket_r[t]) b1_merged[t] = wb_data_r[i];
      end
      if (c_valid_r && c_bucket_r == b1_bucket_r[t]) b1_merged[t] = c_data_r;
    end
  end

  // Stage B2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      b2_valid_r <= 1'b0;
    end else begin
      b2_valid_r <= b1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b1_valid_r) begin
      b2_op_r     <= b1_op_r;
      b2_key_r    <= b1_key_r;
      b2_bucket_r <= b1_bucket_r;
      b2_data_r   <= b1_merged;
      for (int t = 0; t < HASH_TABLES; t++) begin
        b2_same_r[t] <= b2_valid_r && (b2_bucket_r[t] == b1_bucket_r[t]);
      end
    end
  end

  // Forward the update of the request one ahead
  bucket_t [HASH_TABLES-1:0] cur;
  logic [HASH_TABLES-1:0][HASH_WAYS-1:0] way_hit;
  logic [HASH_STASH-1:0] stash_hit;
  logic [HASH_TABLES-1:0][WAY_CNT_W-1:0] used;
  logic [HASH_TABLES-1:0] bucket_full;
  logic found;
  logic found_stash;
  count_t old_count;
  page_t old_base;

  always_comb begin
    for (int t = 0; t < HASH_TABLES; t++) begin
      cur[t] = (b2_same_r[t] && c_valid_r && (c_table_r == t[0])) ? c_data_r : b2_data_r[t];
      used[t] = ways_used(cur[t]);
      bucket_full[t] = (used[t] == WAY_CNT_W'(HASH_WAYS));
      for (int w = 0; w < HASH_WAYS; w++) begin
        way_hit[t][w] = cur[t][w].valid && (cur[t][w].key == b2_key_r);
      end
    end
    for (int s = 0; s < HASH_STASH; s++) begin
      stash_hit[s] = i_stash[s].valid && (i_stash[s].key == b2_key_r);
    end
    found_stash = |stash_hit;
    found = (|way_hit) || found_stash;

    old_count = '0;
    old_base = '0;
    for (int t = 0; t < HASH_TABLES; t++) begin
      for (int w = 0; w < HASH_WAYS; w++) begin
        if (way_hit[t][w]) begin
          old_count |= cur[t][w].count;
          old_base |= cur[t][w].base;
        end
      end
    end
    for (int s = 0; s < HASH_STASH; s++) begin
      if (stash_hit[s]) begin
        old_count |= i_stash[s].count;
        old_base |= i_stash[s].base;
      end
    end
  end

  // Choose the table and the way for a new voxel
  logic new_table;
  logic [WAY_W-1:0] new_way;
  logic stash_free;
  logic go_stash;
  logic table_full;
  logic b2_insert;
  count_t new_count;

  assign new_table  = (used[1] < used[0]);
  assign new_way    = WAY_W'(used[new_table]);
  assign stash_free = (i_stash_used != STASH_CNT_W'(HASH_STASH));
  assign b2_insert  = b2_valid_r && !full_r && (b2_op_r == HOP_INSERT);
  assign go_stash   = !found && bucket_full[0] && bucket_full[1];
  assign table_full = b2_insert && go_stash && !stash_free;
  assign new_count  = old_count + 1'b1;

  // Updated bucket
  logic c_valid_nxt;
  logic c_table_nxt;
  bucket_t c_data_nxt;
  hash_entry_t fresh;

  assign fresh = '{valid: 1'b1, key: b2_key_r, base: '0, count: count_t'(1)};

  always_comb begin
    c_valid_nxt = 1'b0;
    c_table_nxt = new_table;
    c_data_nxt  = cur[new_table];
    if (b2_insert) begin
      if (|way_hit[0] || |way_hit[1]) begin
        c_valid_nxt = 1'b1;
        c_table_nxt = |way_hit[1];
        c_data_nxt  = cur[c_table_nxt];
        for (int w = 0; w < HASH_WAYS; w++) begin
          if (way_hit[c_table_nxt][w]) c_data_nxt[w].count = new_count;
        end
      end else if (!found && !go_stash) begin
        c_valid_nxt = 1'b1;
        c_data_nxt[new_way] = fresh;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= c_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_nxt) begin
      c_table_r  <= c_table_nxt;
      c_bucket_r <= b2_bucket_r[c_table_nxt];
      c_data_r   <= c_data_nxt;
    end
  end

  // Stash update
  always_comb begin
    o_stash_we    = 1'b0;
    o_stash_idx   = i_stash_used[STASH_W-1:0];
    o_stash_wdata = fresh;
    o_stash_alloc = 1'b0;
    if (b2_insert && found_stash) begin
      o_stash_we = 1'b1;
      for (int s = 0; s < HASH_STASH; s++) begin
        if (stash_hit[s]) o_stash_idx = STASH_W'(s);
      end
      o_stash_wdata = '{valid: 1'b1, key: b2_key_r, base: old_base, count: new_count};
    end else if (b2_insert && go_stash && stash_free) begin
      o_stash_we    = 1'b1;
      o_stash_alloc = 1'b1;
    end
  end

  assign o_new_voxel = b2_insert && !found && (!go_stash || stash_free);

  // Full table stops the unit until the next build
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      full_r       <= 1'b0;
      full_pulse_r <= 1'b0;
    end else begin
      full_pulse_r <= table_full;
      if (table_full) full_r <= 1'b1;
    end
  end

  assign o_full = full_pulse_r;

  // Responses: rank for an insert, base page for a placement lookup
  logic rsp_push;
  logic [COUNT_W-1:0] rsp_data;
  logic [RSP_CNT_W-1:0] rsp_count;
  logic rsp_fifo_ready;

  assign rsp_push = b2_valid_r && !full_r && !table_full;
  assign rsp_data = (b2_op_r == HOP_PLACE) ? COUNT_W'(old_base) : old_count;

  ty_fifo #(
      .DATA_W(COUNT_W),
      .DEPTH (RSP_DEPTH)
  ) u_rsp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_valid(rsp_push),
      .o_ready(rsp_fifo_ready),
      .i_data (rsp_data),
      .o_valid(o_rsp_valid),
      .i_ready(i_rsp_ready),
      .o_data (o_rsp_data),
      .o_count(rsp_count)
  );

  // Drain: one entry a cycle for each port, a choice table and row bit 0, whose memories never
  // meet. New keys go to table 0 on a tie, so table 0 takes nearly every write early in a build
  // and needs two ports to keep up. The entry is chosen now and written next cycle straight
  // from the buffer, so an entry whose memory stage Q will read next cycle waits. A read in
  // this cycle misses the write, so B1 merges the written entry as well.
  logic        [PORTS-1:0][WBUF_DEPTH-1:0] eligible;
  logic        [PORTS-1:0][WBUF_DEPTH-1:0] pick;
  logic        [PORTS-1:0]                 pick_valid;
  bucket_idx_t [PORTS-1:0]                 pick_bucket;
  logic        [WBUF_DEPTH-1:0]            drain;

  always_comb begin
    drain = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < WBUF_DEPTH; i++) begin
        eligible[p][i] = wb_valid_r[i] && (port_of(wb_bucket_r[i]) == port_t'(p)) &&
            !q_reads_r[ram_of(wb_bucket_r[i])];
      end
      pick[p] = eligible[p] & (~eligible[p] + 1'b1);
      pick_valid[p] = |eligible[p];
      pick_bucket[p] = '0;
      for (int i = 0; i < WBUF_DEPTH; i++) begin
        if (pick[p][i]) pick_bucket[p] |= wb_bucket_r[i];
      end
      drain |= pick[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      dr_valid_r <= '0;
    end else begin
      dr_valid_r <= pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (pick_valid[p]) begin
        dr_pick_r[p]   <= pick[p];
        dr_bucket_r[p] <= pick_bucket[p];
      end
    end
  end

  // Data of the entries being written, zero when idle because the memory ports are OR-ed.
  // A slot freed last cycle is refilled at the earliest at the end of this one.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      dr_data[p] = '0;
      for (int i = 0; i < WBUF_DEPTH; i++) begin
        if (dr_valid_r[p] && dr_pick_r[p][i]) dr_data[p] |= wb_data_r[i];
      end
    end
  end

  // Memory ports
  always_comb begin
    o_ram_en   = '0;
    o_ram_we   = '0;
    o_ram_addr = '0;
    for (int r = 0; r < RAMS; r++) o_ram_wdata[r] = '0;
    if (a_valid_r) begin
      for (int t = 0; t < HASH_TABLES; t++) begin
        o_ram_en[ram_of(a_bucket_r[t])]   = 1'b1;
        o_ram_addr[ram_of(a_bucket_r[t])] = addr_of(a_bucket_r[t]);
      end
    end
    for (int r = 0; r < RAMS; r++) o_ram_wdata[r] = dr_data[port_of_ram(ram_idx_t'(r))];
    for (int p = 0; p < PORTS; p++) begin
      if (dr_valid_r[p]) begin
        o_ram_en[ram_of(dr_bucket_r[p])]   = 1'b1;
        o_ram_we[ram_of(dr_bucket_r[p])]   = 1'b1;
        o_ram_addr[ram_of(dr_bucket_r[p])] = addr_of(dr_bucket_r[p]);
      end
    end
  end

  // Coalesce stage C into the buffer
  logic [WBUF_DEPTH-1:0] wb_match;
  logic [WBUF_DEPTH-1:0] wb_alloc;
  logic [WBUF_DEPTH-1:0] wb_valid_nxt;
  logic [WBUF_DEPTH-1:0] wb_load;

  always_comb begin
    for (int i = 0; i < WBUF_DEPTH; i++) begin
      wb_match[i] = wb_valid_r[i] && (wb_bucket_r[i] == c_bucket_r);
    end
    wb_alloc = '0;
    for (int i = WBUF_DEPTH - 1; i >= 0; i--) begin
      if (!wb_valid_r[i]) wb_alloc = WBUF_DEPTH'(1) << i;
    end
    wb_load = '0;
    if (c_valid_r) wb_load = (|wb_match) ? wb_match : wb_alloc;
    wb_valid_nxt = (wb_valid_r & ~drain) | wb_load;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      wb_valid_r <= '0;
    end else begin
      wb_valid_r <= wb_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < WBUF_DEPTH; i++) begin
      if (wb_load[i]) begin
        wb_bucket_r[i] <= c_bucket_r;
        wb_data_r[i]   <= c_data_r;
      end
    end
  end

  assign o_mark_valid  = c_valid_r;
  assign o_mark_bucket = c_bucket_r;

  // Accept only with room for every request in flight, the one taken now and one more
  logic [STAGE_CNT_W-1:0] in_flight;
  logic [ WBUF_CNT_W-1:0] wb_used;

  always_comb begin
    in_flight = STAGE_CNT_W'(q_valid_r) + STAGE_CNT_W'(a_valid_r) + STAGE_CNT_W'(b1_valid_r) +
        STAGE_CNT_W'(b2_valid_r);
    wb_used = '0;
    for (int i = 0; i < WBUF_DEPTH; i++) wb_used += WBUF_CNT_W'(wb_valid_r[i]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      ready_r <= 1'b0;
      stall_r <= 1'b0;
    end else begin
      ready_r <= !full_r && !table_full &&
          (32'(rsp_count) + 32'(in_flight) + 2 <= RSP_DEPTH) &&
          (32'(wb_used) + 32'(in_flight) + 32'(c_valid_r) + 2 <= WBUF_DEPTH);
      stall_r <= i_req_valid && !ready_r;
    end
  end

  assign o_req_ready = ready_r;
  assign o_evt_stall = stall_r;
  assign o_idle = !q_valid_r && !a_valid_r && !b1_valid_r && !b2_valid_r && !c_valid_r &&
      !(|wb_valid_r) && !(|dr_valid_r);

`ifndef SYNTHESIS
  // Request held until taken
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));

  // Responses always have room
  a_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_push |-> rsp_fifo_ready);

  // Stage C always finds a buffer entry
  a_wbuf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> |wb_load);

  // A bucket has at most one buffer entry
  a_wbuf_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> $onehot0(wb_match));

  // A key is never present twice among the buckets and the stash it can reach
  a_key_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b2_valid_r && !full_r |-> $onehot0(
      {way_hit, stash_hit}
  ));

  // No memory is read and written in one cycle
  a_no_read_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_valid_r |-> !o_ram_we[ram_of(
      a_bucket_r[0]
  )] && !o_ram_we[ram_of(
      a_bucket_r[1]
  )]);

  // A write names the entry chosen for it
  for (genvar p = 0; p < PORTS; p++) begin : g_drain_assert
    a_drain_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) dr_valid_r[p] |-> $onehot(
        dr_pick_r[p]
    ) && port_of(
        dr_bucket_r[p]
    ) == port_t'(p));
  end

  // Ways fill in order
  a_ways_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b2_valid_r |-> (cur[0][1].valid -> cur[0][0].valid) && (cur[1][1].valid -> cur[1][0].valid) &&
                   (cur[0][3].valid -> cur[0][2].valid) && (cur[1][3].valid -> cur[1][2].valid) &&
                   (cur[0][2].valid -> cur[0][1].valid) && (cur[1][2].valid -> cur[1][1].valid));
`endif

endmodule
