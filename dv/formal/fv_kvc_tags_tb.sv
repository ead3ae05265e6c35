// Cache slot ownership harness under random traffic

module fv_kvc_tags_tb;
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned PAGES = 3 * KVC_SLOTS;
  localparam int unsigned HOLD = 24;
  localparam int unsigned PIN_LIMIT = (1 << PIN_W) - 6;

  typedef struct {
    int unsigned slot;
    int unsigned due;
  } event_t;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     clear;
  logic                     look_valid;
  lookup_t                  look;
  logic [1:0]               miss_room;
  logic [1:0]               rel_valid;
  logic [1:0][SLOT_W-1:0]   rel_slot;
  logic                     coord_done_valid;
  logic [SLOT_W-1:0]        coord_done_slot;
  logic                     kv_done_valid;
  logic [SLOT_W-1:0]        kv_done_slot;
  int unsigned              seed;
  int unsigned              cycle;
  logic                     draining;

  // Pins to release and fills to finish, each with the cycle it is due
  event_t                   pins[$];
  event_t                   fills[$];
  int unsigned              hits;
  int unsigned              misses;
  int unsigned              releases;

  always #1 clk = !clk;

  // Redraw one slot's next-use key a cycle, as the sweep does, with any value
  logic [KVC_SLOTS-1:0][KEY_W-1:0] slot_key = '0;

  always @(negedge clk) slot_key[$urandom_range(KVC_SLOTS - 1)] = KEY_W'($urandom);

  fv_kvc_tags u_fv (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_clear           (clear),
    .i_look_valid      (look_valid),
    .i_look            (look),
    .i_miss_room       (miss_room),
    .i_rel_valid       (rel_valid),
    .i_rel_slot        (rel_slot),
    .i_coord_done_valid(coord_done_valid),
    .i_coord_done_slot (coord_done_slot),
    .i_kv_done_valid   (kv_done_valid),
    .i_kv_done_slot    (kv_done_slot),
    .i_key             (slot_key)
  );

  // Record the pins and fills of the cycle that ends
  always @(posedge clk) begin
    cycle++;
    if (!rst_n || clear) begin
      pins.delete();
      fills.delete();
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (u_fv.take[i]) begin
          pins.push_back('{slot: int'(u_fv.wr.data[i].slot), due: cycle + HOLD + $urandom % 40});
          if (u_fv.hit[i]) hits++;
        end
        if (u_fv.miss_valid[i]) begin
          fills.push_back('{slot: int'(u_fv.miss[i].slot), due: cycle + 2 + $urandom % 30});
          misses++;
        end
      end
    end
  end

  // Drive each cycle after the registers have settled
  always @(negedge clk) begin
    int unsigned page;
    logic        pinned_high;
    look_valid       = 1'b0;
    look             = '0;
    rel_valid        = '0;
    rel_slot         = '0;
    kv_done_valid    = 1'b0;
    kv_done_slot     = '0;
    coord_done_valid = 1'b0;
    coord_done_slot  = '0;
    clear            = 1'b0;
    miss_room        = 2'($urandom);
    if (rst_n) begin
      // Offer a pair of different pages from a pool larger than the cache
      pinned_high = 1'b0;
      for (int s = 0; s < KVC_SLOTS; s++) pinned_high |= u_fv.pin_r[s] >= PIN_W'(PIN_LIMIT);
      if (!draining && !pinned_high && ($urandom % 3) != 0) begin
        look_valid = 1'b1;
        page = $urandom % PAGES;
        look.pair.valid = ($urandom % 4 == 0) ? 2'(1 + $urandom % 2) : 2'b11;
        look.pair.ent[0].page = page_t'(page);
        look.pair.ent[1].page = page_t'((page + 1 + $urandom % (PAGES - 1)) % PAGES);
        look.pair.ent[0].page_count = PAGE_CNT_W'(1 + $urandom % 8);
        look.pair.ent[1].page_count = PAGE_CNT_W'(1 + $urandom % 8);
        look.pair.last = 1'($urandom);
      end

      // Release due pins whose unlink has finished, two at most, on different slots
      for (int j = 0; j < pins.size() && rel_valid != 2'b11; j++) begin
        if (pins[j].due <= cycle && !u_fv.listed[pins[j].slot] &&
            !(rel_valid[0] && rel_slot[0] == SLOT_W'(pins[j].slot))) begin
          rel_slot[rel_valid[0]]  = SLOT_W'(pins[j].slot);
          rel_valid[rel_valid[0]] = 1'b1;
          pins.delete(j);
          releases++;
          j--;
        end
      end

      // Finish one due fill, its coordinates some cycles before
      foreach (fills[j]) begin
        if (!coord_done_valid && fills[j].due == cycle + 1) begin
          coord_done_valid = 1'b1;
          coord_done_slot  = SLOT_W'(fills[j].slot);
        end
      end
      if (fills.size() != 0 && fills[0].due <= cycle) begin
        kv_done_valid = 1'b1;
        kv_done_slot  = SLOT_W'(fills[0].slot);
        void'(fills.pop_front());
      end

      // Invalidate every slot once nothing is pinned or filling
      clear = draining && pins.size() == 0 && fills.size() == 0 && !u_fv.pair_valid_r &&
              rel_valid == '0 && !kv_done_valid;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle    = 0;
    hits     = 0;
    misses   = 0;
    releases = 0;
    draining = 1'b0;

    // Reset, run, drain and clear, run, reset in mid-traffic, run again
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("fv_kvc_tags_tb: traffic for %0d cycles, %0d slots, %0d pages", CYCLES, KVC_SLOTS,
             PAGES);
    repeat (CYCLES / 4) @(posedge clk);
    draining = 1'b1;
    wait (clear);
    @(posedge clk);
    draining = 1'b0;
    $display("fv_kvc_tags_tb: %0d hits, %0d misses, %0d releases, slots cleared", hits, misses,
             releases);
    repeat (CYCLES / 4) @(posedge clk);
    rst_n <= 1'b0;
    $display("fv_kvc_tags_tb: reset in mid-traffic");
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    if (hits < 2000 || misses < 2000 || releases < 8000) begin
      $error("fv_kvc_tags_tb: only %0d hits, %0d misses and %0d releases", hits, misses,
             releases);
    end
    $display("fv_kvc_tags_tb: %0d hits, %0d misses, %0d releases", hits, misses, releases);
    $display("fv_kvc_tags_tb: PASSED");
    $finish;
  end

endmodule
