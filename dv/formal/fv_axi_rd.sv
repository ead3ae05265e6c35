// Read master routing harness

module fv_axi_rd
  import ty_pta_pkg::*;
(
  input logic                           i_clk,
  input logic                           i_rst_n,
  input logic                           i_flush,
  input logic     [RD_CLIENTS-1:0]      i_req_valid,
  input rd_req_t  [RD_CLIENTS-1:0]      i_req,
  input logic                           i_arready,
  input logic                           i_rvalid,
  input logic     [AXI_ID_W-1:0]        i_rid,
  input beat_t                          i_rdata,
  input logic     [1:0]                 i_rresp,
  input logic                           i_rlast,
  input logic     [AXI_ID_W-1:0]        i_watch_id,
  input logic                           i_pick
);

  localparam int unsigned CLIENT_W = $clog2(RD_CLIENTS);
  localparam int unsigned CNT_W = 10;
  localparam int unsigned LIMIT = (1 << CNT_W) - 2;
  localparam int unsigned FILL_BASE = 16;
  localparam int unsigned PAGE_4K = 4096;
  localparam int unsigned AR_W = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W;

  typedef enum logic [1:0] {
    T_IDLE,
    T_QUEUED,
    T_OPEN
  } track_e;

  logic     [RD_CLIENTS-1:0] o_req_ready;
  logic     [RD_CLIENTS-1:0] o_beat_valid;
  rd_beat_t                  o_beat;
  logic                      o_idle;
  logic                      o_err;
  logic                      arvalid;
  logic     [AXI_ID_W-1:0]   arid;
  addr_t                     araddr;
  logic     [7:0]            arlen;
  logic     [2:0]            arsize;
  logic     [1:0]            arburst;
  logic                      rready;

  // Unit under proof
  ty_axi_rd u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_flush        (i_flush),
    .i_req_valid    (i_req_valid),
    .o_req_ready    (o_req_ready),
    .i_req          (i_req),
    .o_beat_valid   (o_beat_valid),
    .o_beat         (o_beat),
    .o_idle         (o_idle),
    .o_err          (o_err),
    .o_m_axi_arvalid(arvalid),
    .i_m_axi_arready(i_arready),
    .o_m_axi_arid   (arid),
    .o_m_axi_araddr (araddr),
    .o_m_axi_arlen  (arlen),
    .o_m_axi_arsize (arsize),
    .o_m_axi_arburst(arburst),
    .i_m_axi_rvalid (i_rvalid),
    .o_m_axi_rready (rready),
    .i_m_axi_rid    (i_rid),
    .i_m_axi_rdata  (i_rdata),
    .i_m_axi_rresp  (i_rresp),
    .i_m_axi_rlast  (i_rlast)
  );

  // Start in reset and keep the watched ID outside reset
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!i_rst_n);
  end

  f_watch_fixed :
  assume property (@(posedge i_clk) !past_valid || !i_rst_n || i_watch_id == $past(i_watch_id));

  // Read IDs as the interface specification lists them
  function automatic logic [AXI_ID_W-1:0] id_of(int unsigned client, logic [RD_SUBID_W-1:0] sub);
    return (client == RD_FILL) ? AXI_ID_W'(FILL_BASE) + AXI_ID_W'(sub) : AXI_ID_W'(client);
  endfunction

  function automatic logic [RD_CLIENTS-1:0] owner_of(logic [AXI_ID_W-1:0] id);
    logic [RD_CLIENTS-1:0] owner;
    owner = '0;
    if (id >= AXI_ID_W'(FILL_BASE)) owner[RD_FILL] = 1'b1;
    else if (id < AXI_ID_W'(RD_FILL)) owner[id[CLIENT_W-1:0]] = 1'b1;
    return owner;
  endfunction

  function automatic logic [RD_SUBID_W-1:0] sub_of(logic [AXI_ID_W-1:0] id);
    return (id >= AXI_ID_W'(FILL_BASE)) ? RD_SUBID_W'(id - AXI_ID_W'(FILL_BASE)) : '0;
  endfunction

  // Aligned burst of 1 to 32 beats inside one 4 KiB page, on an ID some client owns
  function automatic logic ar_legal(logic [AR_W-1:0] ar);
    logic [AXI_ID_W-1:0]  id;
    logic [11:0]          offset;
    logic [AXI_LEN_W-1:0] len;
    id     = ar[AR_W-1-:AXI_ID_W];
    offset = ar[AXI_LEN_W+:12];
    len    = ar[AXI_LEN_W-1:0];
    return owner_of(id) != '0 && len < AXI_LEN_W'(AXI_MAX_BEATS) && offset[4:0] == '0 &&
           13'(offset) + (13'(len) + 1'b1) * 13'(AXI_BEAT_BYTES) <= 13'(PAGE_4K);
  endfunction

  // Handshakes seen at the ports. Several clients can hand over a request in one cycle, and
  // only the client that owns the watched ID can hand over a request on it.
  logic [RD_CLIENTS-1:0] accept;
  logic [CNT_W-1:0]      accept_count;
  logic [RD_CLIENTS-1:0] watch_owner;
  logic [CLIENT_W-1:0]   watch_client;
  logic                  accept_watch;
  logic                  ar_fire;
  logic                  r_last;
  logic                  r_watch;

  assign accept  = i_req_valid & o_req_ready;
  assign ar_fire = arvalid && i_arready;
  assign r_last  = i_rvalid && i_rlast;
  assign r_watch = i_rvalid && i_rid == i_watch_id;

  always_comb begin
    accept_count = '0;
    watch_client = '0;
    watch_owner  = owner_of(i_watch_id);
    for (int c = 0; c < RD_CLIENTS; c++) begin
      accept_count += CNT_W'(accept[c]);
      if (watch_owner[c]) watch_client = CLIENT_W'(c);
    end
    accept_watch = accept[watch_client] &&
                   id_of(int'(watch_client), i_req[watch_client].sub_id) == i_watch_id;
  end

  // Bursts accepted and waiting for their AR, and bursts open on the bus, in all and for the
  // watched ID
  logic [CNT_W-1:0] pend_r;
  logic [CNT_W-1:0] open_r;
  logic [CNT_W-1:0] pend_watch_r;
  logic [CNT_W-1:0] open_watch_r;
  logic [CNT_W:0]   live;

  assign live = {1'b0, pend_r} + {1'b0, open_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r       <= '0;
      open_r       <= '0;
      pend_watch_r <= '0;
      open_watch_r <= '0;
    end else begin
      pend_r       <= pend_r + accept_count - CNT_W'(ar_fire);
      open_r       <= open_r + CNT_W'(ar_fire) - CNT_W'(r_last);
      pend_watch_r <= pend_watch_r + CNT_W'(accept_watch)
                    - CNT_W'(ar_fire && arid == i_watch_id);
      open_watch_r <= open_watch_r + CNT_W'(ar_fire && arid == i_watch_id)
                    - CNT_W'(r_watch && i_rlast);
    end
  end

  // Follow one burst of the watched ID, picked freely at acceptance. Bursts of one ID leave on
  // AR in the order they were handed over, so the count ahead is of the watched ID alone.
  track_e                t_state_r;
  logic [CLIENT_W-1:0]   t_client_r;
  logic [RD_SUBID_W-1:0] t_sub_r;
  addr_t                 t_addr_r;
  logic [AXI_LEN_W-1:0]  t_len_r;
  logic [CNT_W-1:0]      t_ar_ahead_r;
  logic [CNT_W-1:0]      t_r_ahead_r;
  logic [AXI_LEN_W-1:0]  t_index_r;
  logic                  t_start;
  logic                  ar_ours;
  logic                  r_ours;

  assign t_start = t_state_r == T_IDLE && accept_watch && i_pick;
  assign ar_ours = t_state_r == T_QUEUED && ar_fire && arid == i_watch_id && t_ar_ahead_r == '0;
  assign r_ours  = t_state_r != T_IDLE && r_watch && t_r_ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_state_r <= T_IDLE;
    end else begin
      unique case (t_state_r)
        T_IDLE: begin
          if (t_start) begin
            t_state_r    <= T_QUEUED;
            t_client_r   <= watch_client;
            t_sub_r      <= i_req[watch_client].sub_id;
            t_addr_r     <= i_req[watch_client].addr;
            t_len_r      <= i_req[watch_client].len;
            t_ar_ahead_r <= pend_watch_r - CNT_W'(ar_fire && arid == i_watch_id);
            t_r_ahead_r  <= pend_watch_r + open_watch_r - CNT_W'(r_watch && i_rlast);
            t_index_r    <= '0;
          end
        end
        T_QUEUED, T_OPEN: begin
          if (ar_fire && arid == i_watch_id && t_ar_ahead_r != '0) begin
            t_ar_ahead_r <= t_ar_ahead_r - 1'b1;
          end
          if (ar_ours) t_state_r <= T_OPEN;
          if (r_watch && i_rlast && t_r_ahead_r != '0) t_r_ahead_r <= t_r_ahead_r - 1'b1;
          if (r_ours) begin
            t_index_r <= t_index_r + 1'b1;
            if (i_rlast) t_state_r <= T_IDLE;
          end
        end
        default: t_state_r <= T_IDLE;
      endcase
    end
  end

  // Clients ask for aligned bursts of 1 to 32 beats inside one 4 KiB page, with a sub-ID in
  // their range, and hold no more than the counters take
  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_client
    f_req_legal :
    assume property (@(posedge i_clk) !i_rst_n || !i_req_valid[c] ||
                     (i_req[c].len < AXI_LEN_W'(AXI_MAX_BEATS) && i_req[c].addr[4:0] == '0 &&
                      13'(i_req[c].addr[11:0]) + (13'(i_req[c].len) + 1'b1) * 13'(AXI_BEAT_BYTES)
                        <= 13'(PAGE_4K) &&
                      (c == RD_FILL || i_req[c].sub_id == '0)));
  end
  f_req_limit :
  assume property (@(posedge i_clk) !i_rst_n || live <= (CNT_W + 1)'(LIMIT - RD_CLIENTS) ||
                   i_req_valid == '0);

  // Return beats only for open bursts on issued IDs. The watched ID returns its bursts in
  // order, so the tracked burst ends exactly on its last beat.
  f_r_open :
  assume property (@(posedge i_clk) !i_rst_n || !i_rvalid ||
                   (owner_of(i_rid) != '0 &&
                    ((i_rid == i_watch_id) ? open_watch_r != '0 : open_r != open_watch_r)));
  f_r_last :
  assume property (@(posedge i_clk) !i_rst_n || !r_ours ||
                   i_rlast == (t_index_r == t_len_r));

  // Beat delivered one cycle after it arrived
  logic                  due_r;
  logic [RD_CLIENTS-1:0] due_owner_r;
  logic [RD_SUBID_W-1:0] due_sub_r;
  beat_t                 due_data_r;
  logic                  due_last_r;
  logic                  due_err_r;
  logic                  due_ours_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r      <= 1'b0;
      due_ours_r <= 1'b0;
    end else begin
      due_r      <= i_rvalid && !i_flush;
      due_ours_r <= r_ours && !i_flush;
    end
    due_owner_r <= owner_of(i_rid);
    due_sub_r   <= sub_of(i_rid);
    due_data_r  <= i_rdata;
    due_last_r  <= i_rlast;
    due_err_r   <= i_rresp[1];
  end

  // Routing and the tracked burst, in the prover's form
  logic ours_routed;

  assign ours_routed = o_beat_valid == (RD_CLIENTS'(1) << t_client_r) && o_beat.sub_id == t_sub_r;

  p_route :
  assert property (@(posedge i_clk) !i_rst_n || o_beat_valid == (due_r ? due_owner_r : '0));
  p_beat :
  assert property (@(posedge i_clk) !i_rst_n || o_beat_valid == '0 ||
                   (o_beat.sub_id == due_sub_r && o_beat.data == due_data_r &&
                    o_beat.last == due_last_r && o_beat.err == due_err_r));
  p_ours_routed :
  assert property (@(posedge i_clk) !i_rst_n || !due_ours_r || ours_routed);
  p_ours_after_ar :
  assert property (@(posedge i_clk) !i_rst_n || !r_ours || t_state_r == T_OPEN);
  p_ar_ours :
  assert property (@(posedge i_clk) !i_rst_n || !ar_ours ||
                   (arid == id_of(int'(t_client_r), t_sub_r) && araddr == t_addr_r &&
                    arlen == t_len_r));
  p_ar_format :
  assert property (@(posedge i_clk) !i_rst_n || !arvalid ||
                   (arsize == 3'd5 && arburst == 2'b01 && arlen < 8'(AXI_MAX_BEATS) &&
                    araddr[4:0] == '0 &&
                    13'(araddr[11:0]) + (13'(arlen) + 1'b1) * 13'(AXI_BEAT_BYTES) <= 13'(PAGE_4K)));
  p_ar_hold :
  assert property (@(posedge i_clk) !past_valid || !i_rst_n || !$past(i_rst_n) ||
                   !$past(arvalid && !i_arready) ||
                   (arvalid && arid == $past(arid) && araddr == $past(araddr) &&
                    arlen == $past(arlen)));
  p_ar_known :
  assert property (@(posedge i_clk) !i_rst_n || !arvalid || pend_r != '0);
  p_ar_no_wait :
  assert property (@(posedge i_clk) !i_rst_n || pend_r == '0 || arvalid);
  p_idle :
  assert property (@(posedge i_clk) !i_rst_n || o_idle == (live == '0));
  p_one_issue :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.issued & (u_dut.issued - 1'b1)) == '0);
  p_ready_after_flush :
  assert property (@(posedge i_clk) !past_valid || !i_rst_n || !$past(i_flush) ||
                   o_req_ready == '0);
  p_held_not_ready :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.held_r & o_req_ready) == '0);
  p_ready_low :
  assert property (@(posedge i_clk) i_rst_n || (!arvalid && !rready &&
                                                 (!past_valid || $past(i_rst_n) ||
                                                  (o_req_ready == '0 && o_beat_valid == '0))));

  // Invariants that make the proof inductive: the unit's counter, client slots and AR slice
  // against the harness counts, and the tracked burst's place in a slot, the slice or on the bus
  logic                out_valid;
  logic                skid_valid;
  logic [AXI_ID_W-1:0] out_id;
  logic [AXI_ID_W-1:0] skid_id;
  logic                out_ours;
  logic                skid_ours;
  logic [CNT_W-1:0]    slice_count;
  logic [CNT_W-1:0]    slice_watch;
  logic [CNT_W-1:0]    held_count;
  logic [CNT_W-1:0]    held_watch;
  logic                held_legal;
  logic                held_ours;
  logic                track_ok;

  assign out_valid   = u_dut.u_ar_slice.out_valid_r;
  assign skid_valid  = u_dut.u_ar_slice.skid_valid_r;
  assign out_id      = u_dut.u_ar_slice.out_data_r[AR_W-1 -: AXI_ID_W];
  assign skid_id     = u_dut.u_ar_slice.skid_data_r[AR_W-1 -: AXI_ID_W];
  assign out_ours    = u_dut.u_ar_slice.out_data_r == {id_of(int'(t_client_r), t_sub_r),
                                                       t_addr_r, t_len_r};
  assign skid_ours   = u_dut.u_ar_slice.skid_data_r == {id_of(int'(t_client_r), t_sub_r),
                                                        t_addr_r, t_len_r};
  assign slice_count = CNT_W'(out_valid) + CNT_W'(skid_valid);
  assign slice_watch = CNT_W'(out_valid && out_id == i_watch_id) +
                       CNT_W'(skid_valid && skid_id == i_watch_id);
  assign held_ours   = u_dut.held_r[t_client_r] &&
                       u_dut.held_ar_r[t_client_r] == {id_of(int'(t_client_r), t_sub_r),
                                                       t_addr_r, t_len_r};

  // Each slot holds a legal burst on an ID of its own client
  always_comb begin
    held_count = '0;
    held_watch = '0;
    held_legal = 1'b1;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (u_dut.held_r[c]) begin
        held_count += 1'b1;
        held_watch += CNT_W'(u_dut.held_ar_r[c].id == i_watch_id);
        held_legal = held_legal && ar_legal(u_dut.held_ar_r[c]) &&
                     owner_of(u_dut.held_ar_r[c].id) == (RD_CLIENTS'(1) << c) &&
                     (c == RD_FILL || u_dut.held_ar_r[c].id == AXI_ID_W'(c));
      end
    end
  end

  logic t_named;

  assign t_named = id_of(int'(t_client_r), t_sub_r) == i_watch_id &&
                   t_client_r < CLIENT_W'(RD_CLIENTS) &&
                   (t_client_r == CLIENT_W'(RD_FILL) || t_sub_r == '0);

  always_comb begin
    unique case (t_state_r)
      T_IDLE:   track_ok = 1'b1;
      T_QUEUED: track_ok = t_index_r == '0 && t_named &&
                           t_r_ahead_r == open_watch_r + t_ar_ahead_r &&
                           ((t_ar_ahead_r == '0 && out_valid && out_ours) ||
                            (t_ar_ahead_r == CNT_W'(out_valid && out_id == i_watch_id) &&
                             skid_valid && skid_ours) ||
                            (t_ar_ahead_r == slice_watch && held_ours));
      T_OPEN:   track_ok = t_index_r <= t_len_r && t_r_ahead_r < open_watch_r && t_named;
      default:  track_ok = 1'b0;
    endcase
  end

  h_counts :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((CNT_W + 1)'(u_dut.outstanding_r) + (CNT_W + 1)'(held_count) == live &&
                    live <= (CNT_W + 1)'(LIMIT) &&
                    u_dut.idle_r == (live == '0) && slice_count + held_count == pend_r &&
                    slice_watch + held_watch == pend_watch_r && open_watch_r <= open_r &&
                    (!skid_valid || out_valid) && (held_count == '0 || out_valid)));
  h_slice_legal :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!out_valid || ar_legal(u_dut.u_ar_slice.out_data_r)) &&
                    (!skid_valid || ar_legal(u_dut.u_ar_slice.skid_data_r)) && held_legal));
  h_track :
  assert property (@(posedge i_clk) !i_rst_n || track_ok);
  h_due :
  assert property (@(posedge i_clk) !i_rst_n || !due_ours_r ||
                   (due_r && due_owner_r == (RD_CLIENTS'(1) << t_client_r) && due_sub_r == t_sub_r));

`ifndef FORMAL
  // The same properties as concurrent assertions
  s_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid == (due_r ? due_owner_r : '0));
  s_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid != '0 |-> o_beat.sub_id == due_sub_r && o_beat.data == due_data_r &&
                           o_beat.last == due_last_r && o_beat.err == due_err_r);
  s_ours_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_ours && !i_flush |=> ours_routed);
  s_ours_after_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_ours |-> t_state_r == T_OPEN);
  s_ar_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_ours |-> arid == id_of(int'(t_client_r), t_sub_r) && araddr == t_addr_r &&
                arlen == t_len_r);
  s_ar_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arvalid |-> arsize == 3'd5 && arburst == 2'b01 && arlen < 8'(AXI_MAX_BEATS) &&
                araddr[4:0] == '0 &&
                13'(araddr[11:0]) + (13'(arlen) + 1'b1) * 13'(AXI_BEAT_BYTES) <= 13'(PAGE_4K));
  s_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arvalid && !i_arready |=> arvalid && $stable(arid) && $stable(araddr) && $stable(arlen));
  s_ar_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arvalid |-> pend_r != '0);
  s_ar_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r != '0 |-> arvalid);
  s_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle == (live == '0));
  s_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(u_dut.issued));
  s_ready_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> o_req_ready == '0);
  s_held_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (u_dut.held_r & o_req_ready) == '0);
  s_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (CNT_W + 1)'(u_dut.outstanding_r) + (CNT_W + 1)'(held_count) == live &&
    live <= (CNT_W + 1)'(LIMIT) && u_dut.idle_r == (live == '0) &&
    slice_count + held_count == pend_r && slice_watch + held_watch == pend_watch_r &&
    open_watch_r <= open_r && (!skid_valid || out_valid) && (held_count == '0 || out_valid));
  s_slice_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!out_valid || ar_legal(u_dut.u_ar_slice.out_data_r)) &&
    (!skid_valid || ar_legal(u_dut.u_ar_slice.skid_data_r)) && held_legal);
  s_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_ok);
  s_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    due_ours_r |-> due_r && due_owner_r == (RD_CLIENTS'(1) << t_client_r) && due_sub_r == t_sub_r);
  s_ready_low :
  assert property (@(posedge i_clk) !i_rst_n |-> !arvalid && !rready);
  s_client_low :
  assert property (@(posedge i_clk) !i_rst_n |=> i_rst_n || (o_req_ready == '0 &&
                                                            o_beat_valid == '0));
`endif

endmodule
