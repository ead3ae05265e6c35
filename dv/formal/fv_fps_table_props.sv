// Tychy-FPS hash choice table properties

// verilator coverage_off
module fv_fps_table_props
  import ty_fps_pkg::*;
#(
  parameter int unsigned BUFFER_DEPTH = 6,
  parameter bit          SWEEP        = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Port of the table, named as in ty_fps_vox_table
  input logic                i_flush,
  input logic                i_clear,
  input logic [BUCKET_W-1:0] i_clear_bucket,
  input logic                i_issue,
  input logic [BUCKET_W-1:0] i_bucket,
  input logic                o_room,
  input logic [   KEY_W-1:0] i_key,
  input logic                o_hit,
  input logic [  SLOT_W-1:0] o_hit_slot,
  input logic [     WAY_W:0] o_count,
  input logic                i_insert,
  input logic [  SLOT_W-1:0] i_insert_slot,

  // Write buffer, patched row and bank writes inside the table
  input logic        [BUFFER_DEPTH-1:0]                  buf_valid_r,
  input logic        [BUFFER_DEPTH-1:0]                  buf_pending_r,
  input logic        [BUFFER_DEPTH-1:0][   BUCKET_W-1:0] buf_bucket_r,
  input logic        [BUFFER_DEPTH-1:0][HASH_WORD_W-1:0] buf_row_r,
  input hash_entry_t [        WAYS-1:0]                  row,
  input logic        [  HASH_BANKS-1:0]                  bank_we,
  input logic        [  HASH_BANKS-1:0][ HASH_ROW_W-1:0] bank_addr,
  input logic        [ HASH_WORD_W-1:0]                  bank_wdata
);

  typedef hash_entry_t [WAYS-1:0] bucket_t;

  typedef struct packed {
    logic              hit;
    logic [SLOT_W-1:0] slot;
    logic [WAY_W:0]    count;
  } answer_t;

  // Answer of a bucket: the slot of the key if a valid way holds it, and the ways in use
  function automatic answer_t answer(input bucket_t bucket, input logic [KEY_W-1:0] key);
    answer_t result;
    result = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (bucket[w].valid) result.count = result.count + 1'b1;
      if (bucket[w].valid && bucket[w].key == key && !result.hit) begin
        result.hit  = 1'b1;
        result.slot = bucket[w].slot;
      end
    end
    return result;
  endfunction

  function automatic logic in_order(input bucket_t bucket);
    logic ordered;
    ordered = 1'b1;
    for (int w = 1; w < WAYS; w++) begin
      if (bucket[w].valid && !bucket[w-1].valid) ordered = 1'b0;
    end
    return ordered;
  endfunction

  // Lookups in flight: read two cycles after the issue, at the decision stage
  logic                d_valid_r;
  logic                e_valid_r;
  logic [BUCKET_W-1:0] d_bucket_r;
  logic [BUCKET_W-1:0] e_bucket_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      d_valid_r <= 1'b0;
      e_valid_r <= 1'b0;
    end else begin
      d_valid_r <= i_issue;
      e_valid_r <= d_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    d_bucket_r <= i_bucket;
    e_bucket_r <= d_bucket_r;
  end

  // The table is known once a clear has reached its last bucket after reset
  logic clean_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clean_r <= 1'b0;
    else if (i_clear && i_clear_bucket == BUCKET_W'(BUCKETS - 1)) clean_r <= 1'b1;
  end

  // Shadow of every bucket from the clears and inserts, and an image of what the banks hold
  bucket_t shadow_r[BUCKETS];
  bucket_t image_r [BUCKETS];
  bucket_t e_shadow;
  answer_t shadow_answer;

  assign e_shadow = shadow_r[e_bucket_r];
  assign shadow_answer   = answer(e_shadow, i_key);

  always_ff @(posedge i_clk) begin
    if (i_clear) shadow_r[i_clear_bucket] <= '0;
    if (i_insert) begin
      for (int w = 0; w < WAYS; w++) begin
        if (shadow_answer.count == (WAY_W + 1)'(w)) begin
          shadow_r[e_bucket_r][w] <= '{valid: 1'b1, key: i_key, slot: i_insert_slot};
        end
      end
    end
    for (int k = 0; k < HASH_BANKS; k++) begin
      if (bank_we[k]) image_r[{bank_addr[k], HASH_BANK_W'(k)}] <= bank_wdata;
    end
  end

  // One entry a bucket, and every entry holds its bucket's newest row
  logic [BUFFER_DEPTH-1:0] twin;
  logic [BUFFER_DEPTH-1:0] stale;

  always_comb begin
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      twin[i] = 1'b0;
      for (int j = i + 1; j < BUFFER_DEPTH; j++) begin
        if (buf_valid_r[i] && buf_valid_r[j] && buf_bucket_r[i] == buf_bucket_r[j]) begin
          twin[i] = 1'b1;
        end
      end
      stale[i] = buf_valid_r[i] && (buf_row_r[i] != shadow_r[buf_bucket_r[i]]);
    end
  end

  // A bucket with no row waiting in the buffer holds its shadow in its bank
  logic lost;

  logic waiting;

  always_comb begin
    lost    = 1'b0;
    waiting = 1'b0;
    if (SWEEP) begin
      for (int b = 0; b < BUCKETS; b++) begin
        if (image_r[b] != shadow_r[b]) begin
          waiting = 1'b0;
          for (int i = 0; i < BUFFER_DEPTH; i++) begin
            if (buf_pending_r[i] && buf_bucket_r[i] == BUCKET_W'(b)) waiting = 1'b1;
          end
          if (!waiting) lost = 1'b1;
        end
      end
    end
  end

  // Properties in the prover's form

  // A lookup answers from its bucket's newest row, which is the patched row, with ways in order
  p_lookup :
  assert property (@(posedge i_clk) !i_rst_n || !clean_r || !e_valid_r ||
                   (o_hit == shadow_answer.hit && o_count == shadow_answer.count &&
                    (!shadow_answer.hit || o_hit_slot == shadow_answer.slot)));
  p_row :
  assert property (@(posedge i_clk) !i_rst_n || !clean_r || !e_valid_r || row == e_shadow);
  p_ways_in_order :
  assert property (@(posedge i_clk) !i_rst_n || !clean_r || !e_valid_r || in_order(row));

  // The buffer holds a bucket once, with its newest row
  p_one_entry :
  assert property (@(posedge i_clk) !i_rst_n || twin == '0);
  p_buffer_newest :
  assert property (@(posedge i_clk) !i_rst_n || !clean_r || stale == '0);

  // No insert is lost: out of a clear, every bucket with no row waiting holds its shadow
  p_no_loss :
  assert property (@(posedge i_clk) !i_rst_n || !clean_r || i_clear || !lost);

`ifndef FORMAL
  // Callers, as the table's proof assumes them: the clear walks every bucket from 0, a lookup is
  // issued only out of the clear and with room, a flush that drops a waiting row starts a clear,
  // and a key is inserted only at the decision stage, when its bucket lacks it and has a free way
  e_clear_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && i_clear && i_clear_bucket != BUCKET_W'(BUCKETS - 1) |=>
       i_clear && i_clear_bucket == $past(i_clear_bucket) + 1'b1) and
    ($rose(i_clear) |-> i_clear_bucket == '0));
  e_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !i_clear && o_room);
  e_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_flush && buf_pending_r != '0 |=> i_clear);
  e_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_insert |-> e_valid_r && !i_flush &&
                 (!clean_r || (!shadow_answer.hit && shadow_answer.count < (WAY_W + 1)'(WAYS))));

  // The same properties as concurrent assertions
  s_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clean_r && e_valid_r |->
      o_hit == shadow_answer.hit && o_count == shadow_answer.count && (!shadow_answer.hit || o_hit_slot == shadow_answer.slot));
  s_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clean_r && e_valid_r |-> row == e_shadow);
  s_ways_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clean_r && e_valid_r |-> in_order(row));
  s_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) twin == '0);
  s_buffer_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clean_r |-> stale == '0);
  s_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clean_r && !i_clear |-> !lost);
`endif

endmodule
