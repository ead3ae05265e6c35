// Tychy-FPS hash choice table harness under random traffic

module fv_fps_table_tb;

  import ty_fps_pkg::*;

  localparam int unsigned TRAFFIC = 12000;
  localparam int unsigned HOT = 48;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                restart;
  logic                flush;
  logic                issue;
  logic                want_issue;
  logic [BUCKET_W-1:0] bucket;
  logic [   KEY_W-1:0] key;
  logic                want_insert;
  logic                insert;
  logic [  SLOT_W-1:0] slot;
  int unsigned         seed;
  int unsigned         lookups;
  int unsigned         hits;
  int unsigned         inserts;
  int unsigned         merges;
  int unsigned         full_rows;
  int unsigned         held;
  int unsigned         restarts;

  // Buckets of bank 0 and 1 that most lookups go to, so that reads and buffered writes meet
  logic [BUCKET_W-1:0] hot[HOT];

  always #1 clk = !clk;

  fv_fps_table u_h (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_restart    (restart && rst_n),
    .i_flush      (flush && rst_n),
    .i_issue      (issue),
    .i_bucket     (bucket),
    .i_key        (key),
    .i_insert     (insert && rst_n),
    .i_insert_slot(slot)
  );

  // Issue as the voxel pass does, only out of a clear and while the table has room, also in the
  // cycle of a restart
  assign issue = want_issue && rst_n && !u_h.clear_r && u_h.room;

  // Insert a new key at the decision stage, as the voxel pass does, when its bucket has room
  assign insert = want_insert && u_h.u_props.e_valid_r && !u_h.flush &&
                  !u_h.u_props.shadow_answer.hit &&
                  u_h.u_props.shadow_answer.count < (WAY_W + 1)'(WAYS);

  // Drive legal traffic after each edge: lookups to a few buckets, in one bank in every other
  // phase, keys from a small set so that they repeat, a restart of the clear now and then, and a
  // flush during a clear
  always @(posedge clk) begin
    logic same_bank;
    same_bank = (($time / 2000) % 2) == 1;
    restart <= 1'b0;
    flush   <= 1'b0;
    if (rst_n) begin
      if (u_h.u_props.e_valid_r) lookups++;
      if (u_h.u_props.e_valid_r && u_h.hit) hits++;
      if (u_h.u_props.e_valid_r && u_h.count == (WAY_W + 1)'(WAYS)) full_rows++;
      if (insert) inserts++;
      if (insert && (|u_h.u_dut.e_match)) merges++;
      if (want_issue && !u_h.clear_r && !u_h.room) held++;

      if (!u_h.clear_r && !restart && ($urandom % 5000) == 0) begin
        restart <= 1'b1;
        restarts++;
      end else if (u_h.clear_r && ($urandom % 1000) == 0) begin
        flush <= 1'b1;
      end
    end
    want_issue  <= same_bank || ($urandom % 4) != 0;
    if (same_bank) begin
      bucket <= (($urandom % 4) == 0) ? hot[0] : {HASH_ROW_W'($urandom), HASH_BANK_W'(0)};
    end else begin
      bucket <= (($urandom % 8) == 0) ? BUCKET_W'($urandom) : hot[$urandom % HOT];
    end
    key         <= KEY_W'($urandom % (same_bank ? 64 : 16));
    slot        <= SLOT_W'($urandom);
    want_insert <= ($urandom % 4) != 0;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    {restart, flush, want_issue, want_insert} = '0;
    bucket = '0;
    key    = '0;
    slot   = '0;
    for (int i = 0; i < HOT; i++) hot[i] = BUCKET_W'((i % 2) + HASH_BANKS * ($urandom % 8));

    // Reset, clear, run, reset in mid-traffic, clear and run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_fps_table_tb: clear, then traffic for %0d cycles", TRAFFIC);
    repeat (BUCKETS + TRAFFIC) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_fps_table_tb: reset in mid-traffic after %0d lookups", lookups);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (BUCKETS + TRAFFIC) @(posedge clk);
    $display("fv_fps_table_tb: %0d lookups, %0d hits, %0d inserts, %0d merged, %0d full rows, %0d cycles without room, %0d restarts",
             lookups, hits, inserts, merges, full_rows, held, restarts);
    if (lookups < 5000 || hits < 500 || inserts < 300 || merges < 10 || full_rows < 100 ||
        held < 5 || restarts < 1) begin
      $error("fv_fps_table_tb: too little traffic");
    end else begin
      $display("fv_fps_table_tb: PASSED");
    end
    $finish;
  end

endmodule
