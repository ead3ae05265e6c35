// Build job

module ty_build
  import ty_pta_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_flush,
    input  logic     i_start,
    // A build reads only its own descriptor fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_done,
    output logic     o_err_valid,
    output error_e   o_err_code,

    output logic     o_pt_req_valid,
    input  logic     i_pt_req_ready,
    output rd_req_t  o_pt_req,
    input  logic     i_pt_beat_valid,
    input  rd_beat_t i_pt_beat,

    output logic     o_rk_req_valid,
    input  logic     i_rk_req_ready,
    output rd_req_t  o_rk_req,
    input  logic     i_rk_beat_valid,
    input  rd_beat_t i_rk_beat,

    output logic     o_slot_req_valid,
    input  logic     i_slot_req_ready,
    output wr_req_t  o_slot_req,
    output logic     o_slot_beat_valid,
    input  logic     i_slot_beat_ready,
    output wr_beat_t o_slot_beat,
    input  logic     i_slot_pending,

    output logic     o_crd_req_valid,
    input  logic     i_crd_req_ready,
    output wr_req_t  o_crd_req,
    output logic     o_crd_beat_valid,
    input  logic     i_crd_beat_ready,
    output wr_beat_t o_crd_beat,

    output logic                    o_hash_clear,
    output logic                    o_hash_req_valid,
    input  logic                    i_hash_req_ready,
    output hash_req_t               o_hash_req,
    input  logic                    i_hash_rsp_valid,
    output logic                    o_hash_rsp_ready,
    input  logic      [COUNT_W-1:0] i_hash_rsp_data,
    input  logic                    i_hash_full,
    output logic                    o_walk_start,
    input  logic                    i_walk_done,
    input  logic                    i_walk_overflow
);

  localparam int unsigned PT_BUF_BEATS = 64;
  localparam int unsigned PT_MAX_BURST = 32;
  localparam int unsigned RK_BUF_BEATS = 32;
  localparam int unsigned RK_MAX_BURST = 16;
  localparam int unsigned BEATS_W = 18;
  localparam int unsigned PT_LANES = AXI_BEAT_BYTES / 8;
  localparam int unsigned PT_LANE_W = $clog2(PT_LANES);
  localparam int unsigned RK_LANES = AXI_BEAT_BYTES / 4;
  localparam int unsigned RK_LANE_W = $clog2(RK_LANES);
  localparam int unsigned REC_W = 64;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned SLOT_W_BITS = PAGE_W + PAGE_POS_W + 1;
  localparam int unsigned META_DEPTH = 16;
  localparam int unsigned META_CNT_W = $clog2(META_DEPTH + 1);
  localparam int unsigned CRD_DEPTH = 4;
  localparam int unsigned CRD_CNT_W = $clog2(CRD_DEPTH + 1);
  localparam int unsigned BEAT_LSB = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned REC_LSB = $clog2(REC_W / 8);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_COUNT,
    ST_DRAIN,
    ST_WALK,
    ST_PLACE,
    ST_HALT
  } state_e;

  // Point waiting for its hash response
  typedef struct packed {
    coord_t z;
    coord_t y;
    coord_t x;
    count_t rank;
  } meta_t;

  // Response with its point, on its way to the writers
  typedef struct packed {
    logic [WORD_W-1:0] word;
    point_idx_t        idx;
    coord_t            z;
    coord_t            y;
    coord_t            x;
  } result_t;

  state_e                           state_r;
  state_e                           state_nxt;
  count_t                           count_r;
  logic      [          EDGE_W-1:0] edge_r;
  addr_t                            src_r;
  addr_t                            aux_r;
  logic      [AXI_ADDR_W-1:REC_LSB] coord_r;
  count_t                           issued_r;
  count_t                           answered_r;
  logic                             pass_start_r;
  logic                             hash_clear_r;
  logic                             walk_start_r;
  logic                             done_r;
  logic                             err_valid_r;
  error_e                           err_code_r;
  logic                             inserted_r;

  logic                             placing;
  logic                             running;
  logic                             err_now;
  logic                             table_full;
  error_e                           err_code_nxt;
  logic                             count_end;
  logic                             place_end;

  beat_t                            pt_data;
  logic                             pt_valid;
  logic                             pt_pop;
  beat_t                            rk_data;
  logic                             rk_valid;
  logic                             rk_pop;
  logic      [         BEATS_W-1:0] pt_beats;
  logic      [         BEATS_W-1:0] rk_beats;

  logic                             issue;
  logic                             last_issue;
  logic      [   REC_W-COORD_W-1:0] point_rec;
  coord_t                           px;
  coord_t                           py;
  coord_t                           pz;
  count_t                           rank_in;
  hash_req_t                        hash_push;
  logic                             hash_skid_ready;
  meta_t                            meta_push;
  meta_t                            meta_head;
  logic                             meta_valid;
  logic                             meta_ready;
  logic      [      META_CNT_W-1:0] meta_count;

  logic                             rsp_take;
  logic      [     SLOT_W_BITS-1:0] slot;
  result_t                          result_push;
  logic                             result_push_ready;
  logic                             result_valid;
  logic                             result_ready;
  result_t                          result;

  logic                             coal_ready;
  logic                             coal_idle;
  logic                             crd_req_ready;
  logic                             crd_beat_ready;
  wr_req_t                          crd_req_push;
  wr_beat_t                         crd_beat_push;
  logic      [AXI_ADDR_W-1:REC_LSB] crd_addr;
  logic                             crd_busy;
  logic      [       CRD_CNT_W-1:0] crd_req_count;
  logic      [       CRD_CNT_W-1:0] crd_beat_count;
  logic                             crd_ready;

  assign placing = (state_r == ST_PLACE);
  assign running = (state_r == ST_COUNT) || placing;

  // Job parameters
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      count_r <= i_cfg.count;
      edge_r  <= i_cfg.edge_exp;
      src_r   <= i_cfg.src_addr;
      aux_r   <= i_cfg.aux_addr;
      coord_r <= i_cfg.coord_addr[AXI_ADDR_W-1:REC_LSB];
    end
  end

  assign pt_beats = BEATS_W'((32'(count_r) + PT_LANES - 1) >> PT_LANE_W);
  assign rk_beats = BEATS_W'((32'(count_r) + RK_LANES - 1) >> RK_LANE_W);

  // Point and rank streams
  ty_stream_rd #(
      .BUF_BEATS(PT_BUF_BEATS),
      .MAX_BURST(PT_MAX_BURST),
      .BEATS_W  (BEATS_W)
  ) u_points (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_start     (pass_start_r),
      .i_stop      (!running),
      .i_addr      (src_r),
      .i_beats     (pt_beats),
      .o_req_valid (o_pt_req_valid),
      .i_req_ready (i_pt_req_ready),
      .o_req       (o_pt_req),
      .i_beat_valid(i_pt_beat_valid),
      .i_beat      (i_pt_beat),
      .o_valid     (pt_valid),
      .i_ready     (pt_pop),
      .o_data      (pt_data)
  );

  ty_stream_rd #(
      .BUF_BEATS(RK_BUF_BEATS),
      .MAX_BURST(RK_MAX_BURST),
      .BEATS_W  (BEATS_W)
  ) u_ranks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_start     (pass_start_r && placing),
      .i_stop      (!placing),
      .i_addr      (aux_r),
      .i_beats     (rk_beats),
      .o_req_valid (o_rk_req_valid),
      .i_req_ready (i_rk_req_ready),
      .o_req       (o_rk_req),
      .i_beat_valid(i_rk_beat_valid),
      .i_beat      (i_rk_beat),
      .o_valid     (rk_valid),
      .i_ready     (rk_pop),
      .o_data      (rk_data)
  );

  // Pick the next point and its rank
  assign point_rec = pt_data[issued_r[PT_LANE_W-1:0]*REC_W+:REC_W-COORD_W];
  assign px = point_rec[0*COORD_W+:COORD_W];
  assign py = point_rec[1*COORD_W+:COORD_W];
  assign pz = point_rec[2*COORD_W+:COORD_W];
  assign rank_in = rk_data[issued_r[RK_LANE_W-1:0]*WORD_W+:COUNT_W];

  assign last_issue = (issued_r == count_r - 1'b1);
  assign issue = running && !pass_start_r && (issued_r != count_r) && pt_valid &&
                 (rk_valid || !placing) && hash_skid_ready &&
                 (32'(meta_count) < META_DEPTH);
  assign pt_pop = issue && ((&issued_r[PT_LANE_W-1:0]) || last_issue);
  assign rk_pop = issue && placing && ((&issued_r[RK_LANE_W-1:0]) || last_issue);

  // Quantize to the voxel key
  assign hash_push.op = placing ? HOP_PLACE : HOP_INSERT;
  assign hash_push.key.x = px >>> edge_r;
  assign hash_push.key.y = py >>> edge_r;
  assign hash_push.key.z = pz >>> edge_r;

  assign meta_push = '{z: pz, y: py, x: px, rank: rank_in};

  ty_skid #(
      .DATA_W($bits(hash_req_t))
  ) u_hash_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(issue),
      .o_ready(hash_skid_ready),
      .i_data (hash_push),
      .o_valid(o_hash_req_valid),
      .i_ready(i_hash_req_ready),
      .o_data (o_hash_req)
  );

  // Points in flight, in request order
  ty_fifo #(
      .DATA_W($bits(meta_t)),
      .DEPTH (META_DEPTH)
  ) u_meta (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush || pass_start_r),
      .i_valid(issue),
      .o_ready(meta_ready),
      .i_data (meta_push),
      .o_valid(meta_valid),
      .i_ready(rsp_take),
      .o_data (meta_head),
      .o_count(meta_count)
  );

  // Rank or slot word for each response
  assign o_hash_rsp_ready = running && result_push_ready;
  assign rsp_take = i_hash_rsp_valid && o_hash_rsp_ready;
  assign slot = {1'b0, i_hash_rsp_data, PAGE_POS_W'(0)} + SLOT_W_BITS'(meta_head.rank);

  always_comb begin
    result_push.word = placing ? WORD_W'(slot) : WORD_W'(i_hash_rsp_data);
    result_push.idx  = answered_r;
    result_push.z    = meta_head.z;
    result_push.y    = meta_head.y;
    result_push.x    = meta_head.x;
  end

  ty_skid #(
      .DATA_W($bits(result_t))
  ) u_result (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(rsp_take),
      .o_ready(result_push_ready),
      .i_data (result_push),
      .o_valid(result_valid),
      .i_ready(result_ready),
      .o_data (result)
  );

  // Slot map words
  assign crd_ready = !placing || (crd_req_ready && crd_beat_ready);
  assign result_ready = coal_ready && crd_ready;

  ty_build_coalesce u_coalesce (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_start     (pass_start_r),
      .i_addr      (aux_r),
      .i_count     (count_r),
      .i_word_valid(result_valid && crd_ready),
      .o_word_ready(coal_ready),
      .i_word      (result.word),
      .o_req_valid (o_slot_req_valid),
      .i_req_ready (i_slot_req_ready),
      .o_req       (o_slot_req),
      .o_beat_valid(o_slot_beat_valid),
      .i_beat_ready(i_slot_beat_ready),
      .o_beat      (o_slot_beat),
      .o_idle      (coal_idle)
  );

  // Coordinate records, one beat each, replicated so the strobe picks the lane
  assign crd_addr = coord_r + (AXI_ADDR_W - REC_LSB)'(result.word);

  always_comb begin
    crd_req_push.addr = {crd_addr[AXI_ADDR_W-1:BEAT_LSB], BEAT_LSB'(0)};
    crd_req_push.len = '0;
    crd_beat_push.data = {PT_LANES{result.idx, result.z, result.y, result.x}};
    crd_beat_push.strb = AXI_STRB_W'({(REC_W / 8) {1'b1}}) << (crd_addr[BEAT_LSB-1:REC_LSB] * (REC_W / 8));
    crd_beat_push.last = 1'b1;
  end

  // Queue four records, because the write client takes a beat only in the cycle after its request
  ty_fifo #(
      .DATA_W($bits(wr_req_t)),
      .DEPTH (CRD_DEPTH)
  ) u_crd_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(result_valid && result_ready && placing),
      .o_ready(crd_req_ready),
      .i_data (crd_req_push),
      .o_valid(o_crd_req_valid),
      .i_ready(i_crd_req_ready),
      .o_data (o_crd_req),
      .o_count(crd_req_count)
  );

  ty_fifo #(
      .DATA_W($bits(wr_beat_t)),
      .DEPTH (CRD_DEPTH)
  ) u_crd_beat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(result_valid && result_ready && placing),
      .o_ready(crd_beat_ready),
      .i_data (crd_beat_push),
      .o_valid(o_crd_beat_valid),
      .i_ready(i_crd_beat_ready),
      .o_data (o_crd_beat),
      .o_count(crd_beat_count)
  );

  assign crd_busy   = (crd_req_count != '0) || (crd_beat_count != '0);

  // A full flag left over from the previous build drops with the clear, before any insert
  assign table_full = i_hash_full && inserted_r;

  // Pass completion
  assign count_end  = (answered_r == count_r) && !result_valid && coal_idle;
  assign place_end  = count_end && !crd_busy;

  // Job sequence
  always_comb begin
    state_nxt    = state_r;
    err_now      = 1'b0;
    err_code_nxt = ERR_NONE;
    unique case (state_r)
      ST_IDLE: ;
      ST_COUNT: begin
        if (table_full) begin
          err_now      = 1'b1;
          err_code_nxt = ERR_TABLE_FULL;
        end else if (!pass_start_r && count_end) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (table_full) begin
          err_now      = 1'b1;
          err_code_nxt = ERR_TABLE_FULL;
        end else if (!i_slot_pending) begin
          state_nxt = ST_WALK;
        end
      end
      ST_WALK: begin
        if (i_walk_done && i_walk_overflow) begin
          err_now      = 1'b1;
          err_code_nxt = ERR_POOL_FULL;
        end else if (i_walk_done) begin
          state_nxt = ST_PLACE;
        end
      end
      ST_PLACE: begin
        if (!pass_start_r && place_end) state_nxt = ST_IDLE;
      end
      ST_HALT: ;
      default: state_nxt = ST_IDLE;
    endcase
    if (err_now) state_nxt = ST_HALT;
    if (i_start) state_nxt = ST_COUNT;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r      <= ST_IDLE;
      issued_r     <= '0;
      answered_r   <= '0;
      pass_start_r <= 1'b0;
      hash_clear_r <= 1'b0;
      walk_start_r <= 1'b0;
      done_r       <= 1'b0;
      err_valid_r  <= 1'b0;
      err_code_r   <= ERR_NONE;
      inserted_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (i_start) inserted_r <= 1'b0;
      else if (o_hash_req_valid && i_hash_req_ready && (state_r == ST_COUNT)) inserted_r <= 1'b1;
      pass_start_r <= i_start || ((state_r == ST_WALK) && (state_nxt == ST_PLACE));
      hash_clear_r <= i_start;
      walk_start_r <= (state_r == ST_DRAIN) && (state_nxt == ST_WALK);
      done_r       <= placing && (state_nxt == ST_IDLE);
      err_valid_r  <= err_now && !i_start;
      if (err_now) err_code_r <= err_code_nxt;
      if (pass_start_r) begin
        issued_r   <= '0;
        answered_r <= '0;
      end else begin
        if (issue) issued_r <= issued_r + 1'b1;
        if (rsp_take) answered_r <= answered_r + 1'b1;
      end
    end
  end

  assign o_hash_clear = hash_clear_r;
  assign o_walk_start = walk_start_r;
  assign o_done = done_r;
  assign o_err_valid = err_valid_r;
  assign o_err_code = err_code_r;

`ifndef SYNTHESIS
  a_meta_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> meta_ready);
  a_rsp_has_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) rsp_take |-> meta_valid);
  a_rsp_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    rsp_take |-> answered_r < issued_r);
  a_result_to_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    result_valid && result_ready && placing |-> crd_req_ready && crd_beat_ready);
  a_err_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_err_valid |=> !o_err_valid);
  a_done_not_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_err_valid));
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_hash_rsp_valid && !o_hash_rsp_ready && running |=> i_hash_rsp_valid);
`endif

endmodule
