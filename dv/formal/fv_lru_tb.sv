// Release list harness under random traffic

module fv_lru_tb;
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     clear;
  logic [1:0]               take_valid;
  logic [1:0][SLOT_W-1:0]   take_slot;
  logic [1:0]               take_is_hit;
  logic [2:0]               append_valid;
  logic [2:0][SLOT_W-1:0]   append_slot;
  int unsigned              seed;
  int unsigned              allocs;
  int unsigned              hits;
  int unsigned              releases;

  always #1 clk = !clk;

  // Redraw one slot's next-use key a cycle, as the sweep does, with any value
  logic [KVC_SLOTS-1:0][KEY_W-1:0] slot_key = '0;

  always @(negedge clk) slot_key[$urandom_range(KVC_SLOTS - 1)] = KEY_W'($urandom);

  fv_lru u_fv (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_clear       (clear),
    .i_take_valid  (take_valid),
    .i_take_slot   (take_slot),
    .i_take_is_hit (take_is_hit),
    .i_append_valid(append_valid),
    .i_append_slot (append_slot),
    .i_key             (slot_key)
  );

  // Drive each cycle after the registers have settled, from the harness's own view
  always @(negedge clk) begin
    logic [KVC_SLOTS-1:0] used;
    int unsigned          slot;
    int unsigned          count;
    take_valid   = '0;
    take_slot    = '0;
    take_is_hit  = '0;
    append_valid = '0;
    append_slot  = '0;
    clear        = 1'b0;
    used         = '0;
    if (rst_n) begin
      // Clear the list now and then
      clear = ($urandom % 2000) == 0;

      // Take a front slot for a miss, or any slot for a hit
      for (int i = 0; i < 2; i++) begin
        if (u_fv.unlink_room && ($urandom % 3) != 0) begin
          if (($urandom % 2) == 0) begin
            for (int f = 0; f < FRONT; f++) begin
              if (!take_valid[i] && u_fv.front_valid[f] && !used[u_fv.front_slot[f]]) begin
                take_valid[i] = 1'b1;
                take_slot[i]  = u_fv.front_slot[f];
              end
            end
            if (take_valid[i]) allocs++;
          end else begin
            slot = $urandom % KVC_SLOTS;
            if (!used[slot]) begin
              take_valid[i]  = 1'b1;
              take_is_hit[i] = 1'b1;
              take_slot[i]   = SLOT_W'(slot);
              hits++;
            end
          end
          if (take_valid[i]) used[take_slot[i]] = 1'b1;
        end
      end

      // Release pinned slots whose unlink has finished, up to three a cycle
      count = $urandom % 4;
      for (int k = 0; k < 3; k++) begin
        if (k < count) begin
          slot = $urandom % KVC_SLOTS;
          for (int step = 0; step < KVC_SLOTS && !append_valid[k]; step++) begin
            if (u_fv.pinned_r[slot] && !u_fv.linked_r[slot] && !used[slot]) begin
              append_valid[k] = 1'b1;
              append_slot[k]  = SLOT_W'(slot);
              used[slot]      = 1'b1;
              releases++;
            end
            slot = (slot + 1) % KVC_SLOTS;
          end
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    allocs   = 0;
    hits     = 0;
    releases = 0;

    // Reset, run, reset in mid-traffic, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_lru_tb: traffic for %0d cycles, %0d slots", CYCLES, KVC_SLOTS);
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_lru_tb: %0d allocations, %0d hits, %0d releases, reset in mid-traffic", allocs,
             hits, releases);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    if (allocs < 2000 || hits < 2000 || releases < 4000) begin
      $error("fv_lru_tb: only %0d allocations, %0d hits and %0d releases", allocs, hits, releases);
    end
    $display("fv_lru_tb: %0d allocations, %0d hits, %0d releases", allocs, hits, releases);
    $display("fv_lru_tb: PASSED");
    $finish;
  end

endmodule
