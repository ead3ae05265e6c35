// Voxel accumulation and finish pass

module ty_fps_accum
  import ty_fps_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,
    input logic i_mean,

    // Points of the voxel pass
    input  logic       i_pt_valid,
    output logic       o_pt_ready,
    input  vox_point_t i_pt,
    output logic       o_idle,
    output logic       o_stall,

    // Finish pass
    input  logic            i_finish_start,
    input  logic [SLOT_W:0] i_voxels,
    output logic            o_finish_done,

    // Point store, accumulation port
    output logic                    o_rd_en,
    output logic [STORE_BANK_W-1:0] o_rd_bank,
    output logic [ STORE_ROW_W-1:0] o_rd_row,
    input  logic [STORE_WORD_W-1:0] i_rdata,
    output logic                    o_wr_en,
    output logic [STORE_BANK_W-1:0] o_wr_bank,
    output logic [ STORE_ROW_W-1:0] o_wr_row,
    output logic [STORE_WORD_W-1:0] o_wdata,

    // Point store, append port
    output logic    o_app_valid,
    input  logic    i_app_ready,
    output append_t o_app,

    // Voxel records
    output logic o_rec_valid,
    input  logic i_rec_ready,
    output rec_t o_rec
);

  localparam int unsigned HALF_BIT = STORE_BANK_W;
  localparam int unsigned OFFSET_W = COORD_W;
  localparam int unsigned DIVIDEND_W = SUM_W + 1;
  localparam int unsigned DIVISOR_W = COUNT_W + 1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OWN_COPIES = 4;
  localparam int unsigned OWN_SLICE = ENTRY_W / OWN_COPIES;

  // Store row of a slot: bank from bits 4:0, row from bits 13:6
  typedef struct packed {
    logic [STORE_ROW_W-1:0]  row;
    logic [STORE_BANK_W-1:0] bank;
  } row_key_t;

  typedef logic [STORE_WORD_W-1:0] word_t;
  typedef logic [OFFSET_W-1:0] offset_t;

  // Finish pass side data, carried through the dividers
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [INDEX_W-1:0] first_index;
    logic               last;
  } fin_side_t;

  typedef struct packed {
    point_t             point;
    logic [COUNT_W-1:0] count;
    logic [INDEX_W-1:0] first_index;
    logic               last;
  } rec_item_t;

  typedef struct packed {
    point_t point;
    logic   last;
  } app_item_t;

  // Coordinate plus 32,768, which is the coordinate with its sign bit flipped
  function automatic offset_t offset(input logic signed [COORD_W-1:0] coord);
    return {~coord[COORD_W-1], coord[COORD_W-2:0]};
  endfunction

  // The mode is static during a job, so a flop copy takes its fan-out off the job register's path
  logic mean_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mean_r <= 1'b0;
    else mean_r <= i_mean;
  end

  // ---------------------------------------------------------------------------------------------
  // Voxel pass: A reads the point's row, the store registers it in B, C catches the row, D adds
  // the point and E writes the row back. W1 and W2 keep the last two rows written.
  logic                     a_valid_r;
  row_key_t                 a_key_r;
  logic                     a_upper_r;
  logic                     a_first_r;
  offset_t    [        2:0] a_offset_r;
  point_t                   a_init_r;
  logic       [INDEX_W-1:0] a_index_r;
  logic       [ SLOT_W-1:0] a_slot_r;
  logic                     b_valid_r;
  row_key_t                 b_key_r;
  logic                     b_upper_r;
  logic                     b_first_r;
  offset_t    [        2:0] b_offset_r;
  point_t                   b_init_r;
  logic       [        3:0] b_from_r;
  logic                     c_valid_r;
  row_key_t                 c_key_r;
  logic                     c_upper_r;
  logic                     c_first_r;
  offset_t    [        2:0] c_offset_r;
  point_t                   c_init_r;
  logic       [        3:0] c_from_r;
  logic                     d_valid_r;
  row_key_t                 d_key_r;
  logic                     d_upper_r;
  logic                     d_first_r;
  offset_t    [        2:0] d_offset_r;
  logic                     d_from_e_r;
  word_t                    d_older_r;
  logic                     e_valid_r;
  row_key_t                 e_key_r;
  word_t                    e_data_r;
  logic                     w1_valid_r;
  row_key_t                 w1_key_r;
  word_t                    w1_data_r;
  logic                     w2_valid_r;
  row_key_t                 w2_key_r;
  word_t                    w2_data_r;

  logic       [        3:0] a_match;
  logic                     a_read;
  logic                     a_meet;
  logic                     a_go;
  logic                     pt_take;
  logic                     stall_r;
  word_t                    c_older;
  word_t                    c_start;
  logic       [        3:0] c_own;
  word_t                    d_base;
  logic       [ENTRY_W-1:0] d_old;
  acc_entry_t               d_sum_old;
  acc_entry_t               d_sum_new;
  word_t                    d_row_new;

  // Take a point whenever A moves on. Ready comes from registers only, so it can be high in
  // reset and low in the first cycle of a stop. The stage valids drop a point taken then.
  assign pt_take    = i_pt_valid && o_pt_ready;
  assign o_pt_ready = !a_valid_r || a_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      a_valid_r  <= 1'b0;
      b_valid_r  <= 1'b0;
      c_valid_r  <= 1'b0;
      d_valid_r  <= 1'b0;
      e_valid_r  <= 1'b0;
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
    end else begin
      if (pt_take) a_valid_r <= 1'b1;
      else if (a_go) a_valid_r <= 1'b0;
      b_valid_r  <= a_valid_r && a_go;
      c_valid_r  <= b_valid_r;
      d_valid_r  <= c_valid_r;
      e_valid_r  <= d_valid_r;
      w1_valid_r <= e_valid_r;
      w2_valid_r <= w1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pt_take) begin
      a_key_r.row  <= i_pt.slot[SLOT_W-1:HALF_BIT+1];
      a_key_r.bank <= i_pt.slot[STORE_BANK_W-1:0];
      a_upper_r  <= i_pt.slot[HALF_BIT];
      a_first_r  <= i_pt.first;
      a_offset_r <= i_mean ? {offset(i_pt.point.z), offset(i_pt.point.y), offset(i_pt.point.x)} : '0;
      // In FIRST mode an entry holds the count and, in bits 47:0, the first point, which the
      // point that opens the voxel brings in place of the old half
      a_init_r   <= (i_mean || !i_pt.first) ? '0 : i_pt.point;
      a_index_r  <= i_pt.index;
      a_slot_r   <= i_pt.slot;
    end
    b_key_r    <= a_key_r;
    b_upper_r  <= a_upper_r;
    b_first_r  <= a_first_r;
    b_offset_r <= a_offset_r;
    b_init_r   <= a_init_r;
    b_from_r   <= a_match;
    c_key_r    <= b_key_r;
    c_upper_r  <= b_upper_r;
    c_first_r  <= b_first_r;
    c_offset_r <= b_offset_r;
    c_init_r   <= b_init_r;
    c_from_r   <= b_from_r;
    d_key_r    <= c_key_r;
    d_upper_r  <= c_upper_r;
    d_first_r  <= c_first_r;
    d_offset_r <= c_offset_r;
    d_from_e_r <= c_from_r[0];
    d_older_r  <= c_start;
    e_key_r    <= d_key_r;
    e_data_r   <= d_row_new;
    w1_key_r   <= e_key_r;
    w1_data_r  <= e_data_r;
    w2_key_r   <= w1_key_r;
    w2_data_r  <= w1_data_r;
  end

  // A point whose row is still in B, C, D or E skips its read and takes the row from the pipeline.
  // A read that meets E's write on one bank waits a cycle, because a bank has one port.
  assign a_match[0] = b_valid_r && b_key_r == a_key_r;
  assign a_match[1] = c_valid_r && c_key_r == a_key_r;
  assign a_match[2] = d_valid_r && d_key_r == a_key_r;
  assign a_match[3] = e_valid_r && e_key_r == a_key_r;
  assign a_read     = a_valid_r && !(|a_match);
  assign a_meet     = a_read && e_valid_r && e_key_r.bank == a_key_r.bank;
  assign a_go       = !a_meet;

  // Report each lost cycle one cycle late, so that no compare reaches the counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) stall_r <= 1'b0;
    else stall_r <= a_meet;
  end

  assign o_stall = stall_r;

  // Pick the newest copy of the row. Only E's row is new in D's own cycle, so C already picks
  // among the older copies (the rows that E, W1 and W2 hold now were in C, D and E when the
  // point was in A), which keeps the add loop to one mux.
  always_comb begin
    if (c_from_r[1]) c_older = e_data_r;
    else if (c_from_r[2]) c_older = w1_data_r;
    else if (c_from_r[3]) c_older = w2_data_r;
    else c_older = i_rdata;
  end

  // A point that opened its voxel starts its half from zero, or in FIRST mode from the first
  // point. C puts that value in place of the old half, so that the add loop has no term for it.
  always_comb begin
    c_start = c_older;
    if (c_first_r && c_upper_r) c_start[STORE_WORD_W-1:ENTRY_W] = ENTRY_W'(c_init_r);
    else if (c_first_r) c_start[ENTRY_W-1:0] = ENTRY_W'(c_init_r);
  end

  assign d_base = d_from_e_r ? e_data_r : d_older_r;

  // Decode the own-half selects in C, one copy for each slice of the entry. The copies are kept,
  // because synthesis joins equal flops, and a single flop driving all 128 bits of the half
  // slowed the add loop.
  assign c_own = c_first_r ? {2'b00, c_upper_r, !c_upper_r} : {c_from_r[0] && c_upper_r, c_from_r[0] && !c_upper_r,
                                         !c_from_r[0] && c_upper_r, !c_from_r[0] && !c_upper_r};

  (* keep *)
  logic [OWN_COPIES-1:0][3:0] d_own_r;

  always_ff @(posedge i_clk) begin
    d_own_r <= {OWN_COPIES{c_own}};
  end

  // Select the slot's own half in one AND-OR level with its own decoded selects, because the
  // add loop cannot afford the fan-out of d_from_e_r and d_upper_r in series. A point that
  // opened its voxel takes its half from C's word.
  for (genvar s = 0; s < OWN_COPIES; s++) begin : g_own
    localparam int unsigned LOW = s * OWN_SLICE;
    localparam int unsigned HIGH = ENTRY_W + s * OWN_SLICE;

    assign d_old[LOW+:OWN_SLICE] = ({OWN_SLICE{d_own_r[s][0]}} & d_older_r[LOW+:OWN_SLICE])
               | ({OWN_SLICE{d_own_r[s][1]}} & d_older_r[HIGH+:OWN_SLICE])
               | ({OWN_SLICE{d_own_r[s][2]}} & e_data_r[LOW+:OWN_SLICE])
               | ({OWN_SLICE{d_own_r[s][3]}} & e_data_r[HIGH+:OWN_SLICE]);
  end

  // Add the point. FIRST mode adds nothing to an entry that starts as the first point, so both
  // modes share the adders.
  always_comb begin
    d_sum_old       = acc_entry_t'(d_old);
    d_sum_new.count = d_sum_old.count + 1'b1;
    d_sum_new.sum_x = d_sum_old.sum_x + SUM_W'(d_offset_r[0]);
    d_sum_new.sum_y = d_sum_old.sum_y + SUM_W'(d_offset_r[1]);
    d_sum_new.sum_z = d_sum_old.sum_z + SUM_W'(d_offset_r[2]);
    d_row_new = d_upper_r ? {d_sum_new, d_base[ENTRY_W-1:0]} : {d_base[STORE_WORD_W-1:ENTRY_W], d_sum_new};
  end

  assign o_idle = !a_valid_r && !b_valid_r && !c_valid_r && !d_valid_r && !e_valid_r;

  // ---------------------------------------------------------------------------------------------
  // Finish pass: read slot by slot, divide, and hand out records and appends

  logic                          fin_active_r;
  logic                          fin_issued_r;
  logic     [       SLOT_W-1:0]  fin_slot_r;
  logic     [       SLOT_W-1:0]  fin_last_slot_r;
  logic                          fin_read;
  logic                          advance;

  // Read in flight, data on the read bus, and an older word held off the bus
  logic                          wait_valid_r;
  logic                          wait_upper_r;
  logic                          wait_last_r;
  logic     [       SLOT_W-1:0]  wait_slot_r;
  logic                          bus_valid_r;
  logic                          bus_upper_r;
  logic                          bus_last_r;
  logic     [      ENTRY_W-1:0]  bus_entry;
  logic     [      INDEX_W-1:0]  bus_first_index;
  logic                          hold_valid_r;
  logic     [      ENTRY_W-1:0]  hold_entry_r;
  logic     [      INDEX_W-1:0]  hold_first_index_r;
  logic                          hold_last_r;
  logic                          head_valid;
  logic     [      ENTRY_W-1:0]  head_entry;
  logic     [      INDEX_W-1:0]  head_first_index;
  logic                          head_last;
  logic                          head_take;
  logic                          bus_to_hold;

  // Entry, then dividend and divisor
  logic                          ent_valid_r;
  acc_entry_t                    head_sums;
  point_t                        head_point;
  logic     [2:0][    SUM_W-1:0] ent_sum;
  logic     [      COUNT_W-1:0]  ent_count;
  logic     [2:0][    SUM_W-1:0] ent_sum_r;
  logic     [      COUNT_W-1:0]  ent_count_r;
  fin_side_t                     ent_side_r;
  logic                          div_valid_r;
  logic     [2:0][DIVIDEND_W-1:0] div_dividend_r;
  logic     [    DIVISOR_W-1:0]  div_divisor_r;
  fin_side_t                     div_side_r;

  logic                          q_valid;
  logic     [2:0][   COORD_W-1:0] q_quotient;
  fin_side_t                     q_side;
  logic                          div_busy;

  // Output queues
  logic                          rec_room;
  logic                          app_room;
  logic                          rec_fifo_valid;
  logic                          app_fifo_valid;
  rec_item_t                     rec_in;
  rec_item_t                     rec_out;
  app_item_t                     app_in;
  app_item_t                     app_out;
  logic     [    OUT_CNT_W-1:0]  rec_count;
  logic     [    OUT_CNT_W-1:0]  app_count;
  logic                          rec_take;
  logic                          app_take;
  logic                          rec_last_seen_r;
  logic                          app_last_seen_r;
  logic                          rec_last_seen;
  logic                          app_last_seen;
  logic                          finish_done_r;

  // The whole pass moves while both queues have room, which depends on flops only, so no
  // ready of the store or writer reaches the read port
  assign advance  = rec_room && app_room;
  assign fin_read = fin_active_r && !fin_issued_r && advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      fin_active_r <= 1'b0;
      fin_issued_r <= 1'b0;
    end else if (i_finish_start) begin
      fin_active_r <= 1'b1;
      fin_issued_r <= 1'b0;
    end else begin
      if (fin_read && fin_slot_r == fin_last_slot_r) fin_issued_r <= 1'b1;
      if (finish_done_r) fin_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_finish_start) begin
      fin_slot_r      <= '0;
      fin_last_slot_r <= SLOT_W'(i_voxels - 1'b1);
    end else if (fin_read) begin
      fin_slot_r <= fin_slot_r + 1'b1;
    end
  end

  // The store's row reaches the bus two cycles after its read, and the first-index array is read
  // one cycle later to meet it. Both keep their data until the next read, and in this phase only
  // the pass reads them, so read data waits on the bus while the pass stops.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) wait_valid_r <= 1'b0;
    else wait_valid_r <= fin_read;
  end

  always_ff @(posedge i_clk) begin
    if (fin_read) begin
      wait_upper_r <= fin_slot_r[HALF_BIT];
      wait_last_r  <= fin_slot_r == fin_last_slot_r;
      wait_slot_r  <= fin_slot_r;
    end
    if (wait_valid_r) begin
      bus_upper_r <= wait_upper_r;
      bus_last_r  <= wait_last_r;
    end
  end

  assign bus_entry = bus_upper_r ? i_rdata[STORE_WORD_W-1:ENTRY_W] : i_rdata[ENTRY_W-1:0];

  // A read issued in the cycle before a stall replaces the bus a cycle later, so a word still
  // on the bus then moves to the hold register. Every read comes with a step of the pass, which
  // empties the hold register, so one word of hold is enough.
  assign head_valid       = hold_valid_r || bus_valid_r;
  assign head_entry       = hold_valid_r ? hold_entry_r : bus_entry;
  assign head_first_index = hold_valid_r ? hold_first_index_r : bus_first_index;
  assign head_last        = hold_valid_r ? hold_last_r : bus_last_r;
  assign head_take        = advance && head_valid;
  assign bus_to_hold      = wait_valid_r && bus_valid_r && !(head_take && !hold_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      bus_valid_r  <= 1'b0;
      hold_valid_r <= 1'b0;
    end else begin
      bus_valid_r  <= wait_valid_r || (bus_valid_r && !(head_take && !hold_valid_r));
      hold_valid_r <= bus_to_hold || (hold_valid_r && !head_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (bus_to_hold) begin
      hold_entry_r       <= bus_entry;
      hold_first_index_r <= bus_first_index;
      hold_last_r        <= bus_last_r;
    end
  end

  // Register the entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      ent_valid_r <= 1'b0;
      div_valid_r <= 1'b0;
    end else if (advance) begin
      ent_valid_r <= head_valid;
      div_valid_r <= ent_valid_r;
    end
  end

  // FIRST mode divides the first point by one: (2 S + 1) / 2 with S the offset coordinate. Pick
  // the sums here, so that the mode's fan-out stays off the dividend adders.
  assign head_sums  = acc_entry_t'(head_entry);
  assign head_point = head_entry[KEY_W-1:0];

  always_comb begin
    if (mean_r) begin
      ent_sum   = {head_sums.sum_z, head_sums.sum_y, head_sums.sum_x};
      ent_count = head_sums.count;
    end else begin
      ent_sum[0] = SUM_W'(offset(head_point.x));
      ent_sum[1] = SUM_W'(offset(head_point.y));
      ent_sum[2] = SUM_W'(offset(head_point.z));
      ent_count  = COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      ent_sum_r              <= ent_sum;
      ent_count_r            <= ent_count;
      ent_side_r.count       <= head_sums.count;
      ent_side_r.first_index <= head_first_index;
      ent_side_r.last        <= head_last;
    end
  end

  // Form 2 S + c over 2 c, which rounds the mean half up
  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int axis = 0; axis < 3; axis++) begin
        div_dividend_r[axis] <= {ent_sum_r[axis], 1'b0} + DIVIDEND_W'(ent_count_r);
      end
      div_divisor_r <= {ent_count_r, 1'b0};
      div_side_r    <= ent_side_r;
    end
  end

  ty_fps_accum_div #(
      .AXES      (3),
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W),
      .QUOTIENT_W(COORD_W),
      .SIDE_W    ($bits(fin_side_t))
  ) u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_stop),
      .i_advance (advance),
      .i_valid   (div_valid_r),
      .i_dividend(div_dividend_r),
      .i_divisor (div_divisor_r),
      .i_side    (div_side_r),
      .o_valid   (q_valid),
      .o_quotient(q_quotient),
      .o_side    (q_side),
      .o_busy    (div_busy)
  );

  // Subtract 32,768 by flipping the sign bit back
  assign rec_in.point.x     = offset(q_quotient[0]);
  assign rec_in.point.y     = offset(q_quotient[1]);
  assign rec_in.point.z     = offset(q_quotient[2]);
  assign rec_in.count       = q_side.count;
  assign rec_in.first_index = q_side.first_index;
  assign rec_in.last        = q_side.last;
  assign app_in.point       = rec_in.point;
  assign app_in.last        = q_side.last;

  ty_fifo #(
      .DATA_W($bits(rec_item_t)),
      .DEPTH (OUT_DEPTH)
  ) u_rec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_stop),
      .i_valid(q_valid && advance),
      .o_ready(rec_room),
      .i_data (rec_in),
      .o_valid(rec_fifo_valid),
      .i_ready(i_rec_ready),
      .o_data (rec_out),
      .o_count(rec_count)
  );

  ty_fifo #(
      .DATA_W($bits(app_item_t)),
      .DEPTH (OUT_DEPTH)
  ) u_app_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_stop),
      .i_valid(q_valid && advance),
      .o_ready(app_room),
      .i_data (app_in),
      .o_valid(app_fifo_valid),
      .i_ready(i_app_ready),
      .o_data (app_out),
      .o_count(app_count)
  );

  assign o_rec_valid = rec_fifo_valid;
  assign o_app_valid = app_fifo_valid;

  // Pack the voxel record and the sampling entry
  always_comb begin
    vox_rec_t record;
    record             = '0;
    record.point       = rec_out.point;
    record.count       = 32'(rec_out.count);
    record.first_index = 32'(rec_out.first_index);
    o_rec.data         = REC_W'(record);
    o_rec.last         = rec_out.last;

    o_app          = '0;
    o_app.valid[0] = 1'b1;
    o_app.point[0] = app_out.point;
    o_app.last     = app_out.last;
  end

  // Done once the last record and the last append have both been taken
  assign rec_take      = o_rec_valid && i_rec_ready;
  assign app_take      = o_app_valid && i_app_ready;
  assign rec_last_seen = rec_last_seen_r || (rec_take && rec_out.last);
  assign app_last_seen = app_last_seen_r || (app_take && app_out.last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop || i_finish_start) begin
      rec_last_seen_r <= 1'b0;
      app_last_seen_r <= 1'b0;
      finish_done_r   <= 1'b0;
    end else begin
      rec_last_seen_r <= rec_last_seen && !finish_done_r;
      app_last_seen_r <= app_last_seen && !finish_done_r;
      finish_done_r   <= fin_active_r && !finish_done_r && rec_last_seen && app_last_seen;
    end
  end

  assign o_finish_done = finish_done_r;

  // ---------------------------------------------------------------------------------------------
  // Store and first-index ports

  logic                     index_en;
  logic                     index_we;
  logic [SLOT_W-1:0]        index_addr;

  // Accesses of the first cycle of a stop belong to the stopped job and are harmless, because
  // every load or voxel pass rewrites what it reads
  assign o_rd_en   = (a_read && a_go) || fin_read;
  assign o_rd_bank = fin_active_r ? fin_slot_r[STORE_BANK_W-1:0] : a_key_r.bank;
  assign o_rd_row  = fin_active_r ? fin_slot_r[SLOT_W-1:HALF_BIT+1] : a_key_r.row;
  assign o_wr_en   = e_valid_r;
  assign o_wr_bank = e_key_r.bank;
  assign o_wr_row  = e_key_r.row;
  assign o_wdata   = e_data_r;

  // Note the first point of each voxel by slot
  assign index_we   = a_valid_r && a_go && a_first_r;
  assign index_en   = index_we || wait_valid_r;
  assign index_addr = fin_active_r ? wait_slot_r : a_slot_r;

  ty_ram_sp #(
      .DATA_W(INDEX_W),
      .DEPTH (MAX_ENTRIES)
  ) u_first_index (
      .i_clk  (i_clk),
      .i_en   (index_en),
      .i_we   (index_we),
      .i_addr (index_addr),
      .i_wdata(a_index_r),
      .o_rdata(bus_first_index)
  );

`ifndef SYNTHESIS
  // One port a bank
  a_bank_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_en && o_wr_en |-> o_rd_bank != o_wr_bank);

  // Forwarding: C and D take the row from exactly the stages that still hold a newer copy of it
  a_from_d :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_valid_r |-> c_from_r[0] == (d_valid_r && d_key_r == c_key_r));
  a_from_e :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_valid_r |-> c_from_r[1] == (e_valid_r && e_key_r == c_key_r));
  a_from_w1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_valid_r |-> c_from_r[2] == (w1_valid_r && w1_key_r == c_key_r));
  a_from_w2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_valid_r |-> c_from_r[3] == (w2_valid_r && w2_key_r == c_key_r));
  a_add_from_e :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_valid_r |-> d_from_e_r == (e_valid_r && e_key_r == d_key_r));

  a_own_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_valid_r && !d_first_r |-> d_old == (d_upper_r ? d_base[STORE_WORD_W-1:ENTRY_W] : d_base[ENTRY_W-1:0]));
  a_first_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_valid_r && c_first_r |=> d_old == ENTRY_W'($past(c_init_r)));

  // Phases never overlap
  a_finish_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_finish_start |-> o_idle && !i_pt_valid && !fin_active_r && i_voxels != '0);
  a_no_point_in_finish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fin_active_r |-> !i_pt_valid && o_idle);

  // The store writes a row when its upper entry is appended, so the rows of every appended
  // slot must have been read already
  logic [SLOT_W:0] app_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop || i_finish_start) app_slot_r <= '0;
    else if (app_take) app_slot_r <= app_slot_r + 1'b1;
  end

  a_read_before_append :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    app_take |-> fin_issued_r || (SLOT_W + 1)'(fin_slot_r) > app_slot_r);

  // Handshakes
  a_pt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_stop && i_pt_valid && !o_pt_ready |=> i_stop || (i_pt_valid && $stable(i_pt)));
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_stop && o_rec_valid && !i_rec_ready |=> i_stop || (o_rec_valid && $stable(o_rec)));
  a_app_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_stop && o_app_valid && !i_app_ready |=> i_stop || (o_app_valid && $stable(o_app)));
  a_hold_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bus_to_hold |-> !hold_valid_r || head_take);
  a_head_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_stop && head_valid && !advance |=> i_stop || (head_valid && $stable(head_entry)
      && $stable(head_first_index) && $stable(head_last)));
  a_pushed_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    q_valid && advance |-> rec_count < OUT_CNT_W'(OUT_DEPTH) && app_count < OUT_CNT_W'(OUT_DEPTH));
  a_done_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_finish_done |-> !wait_valid_r && !head_valid && !ent_valid_r && !div_valid_r && !div_busy);
`endif

endmodule
