// Voxel hash choice table

module ty_fps_vox_table
  import ty_fps_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 6
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Clear pass, one bucket a cycle
    input logic                i_clear,
    input logic [BUCKET_W-1:0] i_clear_bucket,

    // Lookup issue
    input  logic                i_issue,
    input  logic [BUCKET_W-1:0] i_bucket,
    output logic                o_room,

    // Lookup at the decision stage, two cycles after the issue
    input  logic [ KEY_W-1:0] i_key,
    output logic              o_hit,
    output logic [SLOT_W-1:0] o_hit_slot,
    output logic [   WAY_W:0] o_count,

    // Insert into the first free way
    input logic              i_insert,
    input logic [SLOT_W-1:0] i_insert_slot
);

  localparam int unsigned BUFFER_CNT_W = $clog2(BUFFER_DEPTH + 1);

  typedef hash_entry_t [WAYS-1:0] bucket_t;

  typedef struct packed {
    logic              hit;
    logic [SLOT_W-1:0] slot;
    logic [WAY_W:0]    count;
  } lookup_t;

  // Find the key in a bucket and count its filled ways
  function automatic lookup_t look_up(input bucket_t bucket, input logic [KEY_W-1:0] key);
    lookup_t result;
    result = '0;
    for (int w = 0; w < WAYS; w++) begin
      result.count = result.count + (WAY_W + 1)'(bucket[w].valid);
      if (bucket[w].valid && (bucket[w].key == key)) begin
        result.hit  = 1'b1;
        result.slot = result.slot | bucket[w].slot;
      end
    end
    return result;
  endfunction

  // Write buffer: a row waits here until its bank is free. A pending entry holds the newest
  // contents of its bucket, and no two entries hold the same bucket.
  logic    [BUFFER_DEPTH-1:0]                  buf_valid_r;
  logic    [BUFFER_DEPTH-1:0]                  buf_pending_r;
  logic    [BUFFER_DEPTH-1:0][   BUCKET_W-1:0] buf_bucket_r;
  logic    [BUFFER_DEPTH-1:0][HASH_WORD_W-1:0] buf_row_r;
  logic    [BUFFER_CNT_W-1:0]                  occupancy;

  // Pipeline behind the issue
  logic                                        d_valid_r;
  logic                                        d_skip_r;
  logic    [    BUCKET_W-1:0]                  d_bucket_r;
  logic                                        e_valid_r;
  logic    [    BUCKET_W-1:0]                  e_bucket_r;
  bucket_t                                     e_row_r;
  logic                                        e_same_r;
  logic                                        prev_valid_r;
  bucket_t                                     prev_row_r;
  logic                                        use_prev;
  bucket_t                                     row;
  lookup_t                                     read_lookup;
  lookup_t                                     prev_lookup;
  lookup_t                                     lookup;
  bucket_t                                     insert_row;

  // Write selection
  logic    [BUFFER_DEPTH-1:0]                  same_hit;
  logic    [BUFFER_DEPTH-1:0]                  bank_free;
  logic    [BUFFER_DEPTH-1:0]                  write_sel;
  logic                                        write_valid;
  logic                                        skip_read;
  logic    [    BUCKET_W-1:0]                  write_bucket;
  logic    [ HASH_WORD_W-1:0]                  write_row;

  // Banks
  logic    [  HASH_BANKS-1:0]                  bank_en;
  logic    [  HASH_BANKS-1:0]                  bank_we;
  logic    [  HASH_BANKS-1:0][ HASH_ROW_W-1:0] bank_addr;
  logic    [ HASH_WORD_W-1:0]                  bank_wdata;
  logic    [  HASH_BANKS-1:0][HASH_WORD_W-1:0] bank_rdata;
  logic    [  HASH_BANKS-1:0]                  bank_rd;
  logic    [  HASH_BANKS-1:0]                  bank_wr;
  logic    [  HASH_BANKS-1:0]                  bank_clr;

  // Patches
  logic    [BUFFER_DEPTH-1:0]                  d_match;
  logic    [ HASH_WORD_W-1:0]                  d_row;
  logic    [BUFFER_DEPTH-1:0]                  e_match;
  logic    [BUFFER_DEPTH-1:0]                  free_first;
  logic    [BUFFER_DEPTH-1:0]                  target;

  // Count the entries in use
  always_comb begin
    occupancy = '0;
    for (int i = 0; i < BUFFER_DEPTH; i++) occupancy = occupancy + BUFFER_CNT_W'(buf_valid_r[i]);
  end

  // Leave room for every point that may still insert
  assign o_room = (32'(occupancy) + 32'(d_valid_r) + 32'(e_valid_r) + 1) <= BUFFER_DEPTH;

  // Pick the write of this cycle
  always_comb begin
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      same_hit[i] = buf_valid_r[i] && buf_pending_r[i] && i_issue && (buf_bucket_r[i] == i_bucket);
      bank_free[i] = buf_valid_r[i] && buf_pending_r[i] &&
          !(i_issue && (buf_bucket_r[i][HASH_BANK_W-1:0] == i_bucket[HASH_BANK_W-1:0]));
    end
  end

  // A write to the bucket being read goes first and replaces the read, because the entry holds the
  // newest row and stays one more cycle for the patch below
  always_comb begin
    write_sel = '0;
    skip_read = |same_hit;
    if (skip_read) begin
      write_sel = same_hit;
    end else begin
      for (int i = BUFFER_DEPTH - 1; i >= 0; i--) begin
        if (bank_free[i]) write_sel = BUFFER_DEPTH'(1) << i;
      end
    end
  end

  assign write_valid = |write_sel;

  always_comb begin
    write_bucket = '0;
    write_row    = '0;
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      if (write_sel[i]) begin
        write_bucket = write_bucket | buf_bucket_r[i];
        write_row    = write_row | buf_row_r[i];
      end
    end
  end

  // Drive the banks
  assign bank_wdata = i_clear ? '0 : write_row;

  always_comb begin
    for (int k = 0; k < HASH_BANKS; k++) begin
      bank_rd[k]  = i_issue && !skip_read && (i_bucket[HASH_BANK_W-1:0] == HASH_BANK_W'(k));
      bank_wr[k]  = write_valid && (write_bucket[HASH_BANK_W-1:0] == HASH_BANK_W'(k));
      bank_clr[k] = i_clear && (i_clear_bucket[HASH_BANK_W-1:0] == HASH_BANK_W'(k));
      bank_en[k]  = bank_rd[k] || bank_wr[k] || bank_clr[k];
      bank_we[k]  = bank_wr[k] || bank_clr[k];
      if (bank_clr[k]) bank_addr[k] = i_clear_bucket[BUCKET_W-1:HASH_BANK_W];
      else if (bank_wr[k]) bank_addr[k] = write_bucket[BUCKET_W-1:HASH_BANK_W];
      else bank_addr[k] = i_bucket[BUCKET_W-1:HASH_BANK_W];
    end
  end

  for (genvar k = 0; k < HASH_BANKS; k++) begin : g_bank
    ty_ram_sp #(
        .DATA_W(HASH_WORD_W),
        .DEPTH (HASH_ROWS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[k]),
        .i_we   (bank_we[k]),
        .i_addr (bank_addr[k]),
        .i_wdata(bank_wdata),
        .o_rdata(bank_rdata[k])
    );
  end

  // Track the issued points
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      d_valid_r    <= 1'b0;
      e_valid_r    <= 1'b0;
      prev_valid_r <= 1'b0;
    end else begin
      d_valid_r    <= i_issue;
      e_valid_r    <= d_valid_r;
      prev_valid_r <= i_insert;
    end
  end

  // Patch the read row with a newer row from the buffer
  always_comb begin
    d_row = bank_rdata[d_bucket_r[HASH_BANK_W-1:0]];
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      d_match[i] = buf_valid_r[i] && (buf_bucket_r[i] == d_bucket_r);
      if (d_match[i]) d_row = buf_row_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      d_bucket_r <= i_bucket;
      d_skip_r   <= skip_read;
    end
    e_bucket_r <= d_bucket_r;
    e_row_r    <= d_row;
    e_same_r   <= (d_bucket_r == e_bucket_r);
    prev_row_r <= insert_row;
  end

  // Patch with the insert of the last cycle, which the buffer did not yet hold at the patch above.
  // That insert came from the point one stage ahead, so the bucket compare is done a cycle early,
  // and the key is looked up in both rows so that the row select stays off the compare.
  assign use_prev    = prev_valid_r && e_same_r;
  assign row         = use_prev ? prev_row_r : e_row_r;
  assign read_lookup = look_up(e_row_r, i_key);
  assign prev_lookup = look_up(prev_row_r, i_key);
  assign lookup      = use_prev ? prev_lookup : read_lookup;
  assign o_hit       = lookup.hit;
  assign o_hit_slot  = lookup.slot;
  assign o_count     = lookup.count;

  // Fill the first free way, since ways fill in order
  always_comb begin
    insert_row = row;
    for (int w = 0; w < WAYS; w++) begin
      if (lookup.count == (WAY_W + 1)'(w)) begin
        insert_row[w].valid = 1'b1;
        insert_row[w].key   = i_key;
        insert_row[w].slot  = i_insert_slot;
      end
    end
  end

  // Merge an insert into the entry of its bucket, or take the first free entry
  always_comb begin
    free_first = '0;
    for (int i = BUFFER_DEPTH - 1; i >= 0; i--) begin
      e_match[i] = buf_valid_r[i] && (buf_bucket_r[i] == e_bucket_r);
      if (!buf_valid_r[i]) free_first = BUFFER_DEPTH'(1) << i;
    end
    target = (|e_match) ? e_match : free_first;
  end

  // Update the buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      buf_valid_r   <= '0;
      buf_pending_r <= '0;
    end else begin
      for (int i = 0; i < BUFFER_DEPTH; i++) begin
        if (i_insert && target[i]) begin
          buf_valid_r[i]   <= 1'b1;
          buf_pending_r[i] <= 1'b1;
        end else if (write_sel[i]) begin
          buf_valid_r[i]   <= skip_read;
          buf_pending_r[i] <= 1'b0;
        end else if (!buf_pending_r[i]) begin
          buf_valid_r[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      if (i_insert && target[i]) begin
        buf_bucket_r[i] <= e_bucket_r;
        buf_row_r[i]    <= insert_row;
      end
    end
  end

`ifndef SYNTHESIS
  function automatic logic ways_in_order(input bucket_t bucket);
    logic ordered;
    ordered = 1'b1;
    for (int w = 1; w < WAYS; w++) begin
      if (bucket[w].valid && !bucket[w-1].valid) ordered = 1'b0;
    end
    return ordered;
  endfunction

  a_one_op_a_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bank_rd & bank_wr) == '0 && (bank_rd & bank_clr) == '0 && (bank_wr & bank_clr) == '0);
  a_no_buffer_write_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !write_valid && !i_issue);
  a_insert_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert |-> (|target));
  a_insert_after_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert |-> e_valid_r);
  a_one_entry_a_bucket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(e_match) && $onehot0(d_match));
  a_skipped_read_patched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      d_valid_r && d_skip_r |-> (|d_match));
  a_ways_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e_valid_r |-> ways_in_order(row));
  a_room_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(occupancy) + 32'(d_valid_r) + 32'(e_valid_r) <= BUFFER_DEPTH);
`endif

endmodule
