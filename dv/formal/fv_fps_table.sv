// Tychy-FPS hash choice table harness

module fv_fps_table
  import ty_fps_pkg::*;
#(
  parameter int unsigned BUFFER_DEPTH = 6,
  parameter bit          SWEEP        = 1'b1
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_restart,
  input logic                i_flush,
  input logic                i_issue,
  input logic [BUCKET_W-1:0] i_bucket,
  input logic [   KEY_W-1:0] i_key,
  input logic                i_insert,
  input logic [  SLOT_W-1:0] i_insert_slot
);

  logic                room;
  logic                hit;
  logic [  SLOT_W-1:0] hit_slot;
  logic [     WAY_W:0] count;
  logic                flush;
  logic                clear_r;
  logic [BUCKET_W-1:0] clear_bucket_r;

  // Unit under proof
  ty_fps_vox_table #(
    .BUFFER_DEPTH(BUFFER_DEPTH)
  ) u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_flush       (flush),
    .i_clear       (clear_r),
    .i_clear_bucket(clear_bucket_r),
    .i_issue       (i_issue),
    .i_bucket      (i_bucket),
    .o_room        (room),
    .i_key         (i_key),
    .o_hit         (hit),
    .o_hit_slot    (hit_slot),
    .o_count       (count),
    .i_insert      (i_insert),
    .i_insert_slot (i_insert_slot)
  );

  // Clear as the voxel pass runs it: one bucket a cycle from reset and from each restart, which
  // also flushes the buffer. A stop during the clear flushes without restarting it.
  assign flush = i_restart || i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      clear_r        <= 1'b1;
      clear_bucket_r <= '0;
    end else if (clear_r) begin
      clear_r        <= (clear_bucket_r != BUCKET_W'(BUCKETS - 1));
      clear_bucket_r <= clear_bucket_r + 1'b1;
    end
  end

  // Properties, shared with the top-level testbench
  logic        [BUFFER_DEPTH-1:0]                  buf_valid;
  logic        [BUFFER_DEPTH-1:0]                  buf_pending;
  logic        [BUFFER_DEPTH-1:0][   BUCKET_W-1:0] buf_bucket;
  logic        [BUFFER_DEPTH-1:0][HASH_WORD_W-1:0] buf_row;
  hash_entry_t [        WAYS-1:0]                  row;
  logic        [  HASH_BANKS-1:0]                  bank_we;
  logic        [  HASH_BANKS-1:0][ HASH_ROW_W-1:0] bank_addr;
  logic        [ HASH_WORD_W-1:0]                  bank_wdata;

  assign buf_valid   = u_dut.buf_valid_r;
  assign buf_pending = u_dut.buf_pending_r;
  assign buf_bucket  = u_dut.buf_bucket_r;
  assign buf_row     = u_dut.buf_row_r;
  assign row         = u_dut.row;
  assign bank_we     = u_dut.bank_we;
  assign bank_addr   = u_dut.bank_addr;
  assign bank_wdata  = u_dut.bank_wdata;

  fv_fps_table_props #(
    .BUFFER_DEPTH(BUFFER_DEPTH),
    .SWEEP       (SWEEP)
  ) u_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_flush       (flush),
    .i_clear       (clear_r),
    .i_clear_bucket(clear_bucket_r),
    .i_issue       (i_issue),
    .i_bucket      (i_bucket),
    .o_room        (room),
    .i_key         (i_key),
    .o_hit         (hit),
    .o_hit_slot    (hit_slot),
    .o_count       (count),
    .i_insert      (i_insert),
    .i_insert_slot (i_insert_slot),
    .buf_valid_r   (buf_valid),
    .buf_pending_r (buf_pending),
    .buf_bucket_r  (buf_bucket),
    .buf_row_r     (buf_row),
    .row           (row),
    .bank_we       (bank_we),
    .bank_addr     (bank_addr),
    .bank_wdata    (bank_wdata)
  );

  // Start in reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  // The voxel pass issues only out of a clear and while the table has room, also in the cycle of
  // a stop, restarts the clear only out of a clear, stops a pass only with a restart, and inserts a key at the decision stage
  // only if the bucket lacks it and has a free way
  always_comb begin
    if (!past_valid) assume (!i_rst_n);
    if (!i_rst_n) assume (!i_restart && !i_flush && !i_issue && !i_insert);
    if (i_issue) assume (!clear_r && room);
    if (i_restart) assume (!clear_r);
    if (i_flush) assume (clear_r || i_restart);
    if (i_insert) begin
      assume (u_props.e_valid_r && !flush && !u_props.shadow_answer.hit &&
              u_props.shadow_answer.count < (WAY_W + 1)'(WAYS));
    end
  end

`ifdef COVER
  // Reach a hit out of the clear, a lookup patched by the previous insert, a lookup served by a
  // buffered row in place of its read, a merge into a waiting row, and a table out of room
  always_comb begin
    if (i_rst_n && u_props.clean_r) begin
      cover (u_props.e_valid_r && hit);
      cover (u_props.e_valid_r && u_dut.use_prev);
      cover (i_issue && u_dut.skip_read);
      cover (i_insert && (|u_dut.e_match));
      cover (!clear_r && !room);
    end
  end
`endif

endmodule
