// AXI4 write master

module ty_axi_wr
  import ty_pta_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,

  // Write clients
  input  logic     [WR_CLIENTS-1:0] i_req_valid,
  output logic     [WR_CLIENTS-1:0] o_req_ready,
  input  wr_req_t  [WR_CLIENTS-1:0] i_req,
  input  logic     [WR_CLIENTS-1:0] i_beat_valid,
  output logic     [WR_CLIENTS-1:0] o_beat_ready,
  input  wr_beat_t [WR_CLIENTS-1:0] i_beat,
  output logic     [WR_CLIENTS-1:0] o_done,
  output logic     [WR_CLIENTS-1:0] o_done_err,
  output logic     [WR_CLIENTS-1:0] o_pending,
  output logic                      o_idle,
  output logic                      o_err,

  // AW channel
  output logic                  o_m_axi_awvalid,
  input  logic                  i_m_axi_awready,
  output logic [  AXI_ID_W-1:0] o_m_axi_awid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
  output logic [           7:0] o_m_axi_awlen,
  output logic [           2:0] o_m_axi_awsize,
  output logic [           1:0] o_m_axi_awburst,

  // W channel
  output logic                  o_m_axi_wvalid,
  input  logic                  i_m_axi_wready,
  output logic [AXI_DATA_W-1:0] o_m_axi_wdata,
  output logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
  output logic                  o_m_axi_wlast,

  // B channel
  input  logic                i_m_axi_bvalid,
  output logic                o_m_axi_bready,
  input  logic [AXI_ID_W-1:0] i_m_axi_bid,
  // SLVERR and DECERR both set bit 1, so bit 0 is not needed
  // verilator lint_off UNUSEDSIGNAL
  input  logic [         1:0] i_m_axi_bresp
  // verilator lint_on UNUSEDSIGNAL
);

  // Three bursts of the largest size: one streams on W, one waits for its
  // turn and one fills, which keeps W busy back to back at eight beats
  localparam int unsigned BUF_DEPTH = 3 * WR_MAX_BEATS;
  localparam int unsigned PTR_W = $clog2(BUF_DEPTH);
  localparam int unsigned FILL_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned CLIENT_W = $clog2(WR_CLIENTS);
  localparam int unsigned REQ_DEPTH = 2;
  localparam int unsigned REQ_PTR_W = 1;
  localparam int unsigned REQ_CNT_W = 2;
  localparam int unsigned AWQ_DEPTH = 4;
  localparam int unsigned MAX_OUTSTANDING = 32;
  localparam int unsigned CNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned BURST_BYTES_W = 13;
  localparam int unsigned PAGE_4K = 4096;
  localparam logic [2:0] SIZE_32B = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic [CLIENT_W-1:0]  client;
    addr_t                addr;
    logic [AXI_LEN_W-1:0] len;
  } burst_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } buf_ent_t;

  // Request slots and arbitration
  logic     [WR_CLIENTS-1:0]                            req_ready_r;
  logic     [WR_CLIENTS-1:0]                            taken;
  logic     [WR_CLIENTS-1:0]                            held_r;
  logic     [WR_CLIENTS-1:0]                            held_nxt;
  wr_req_t  [WR_CLIENTS-1:0]                            held_req_r;
  logic     [WR_CLIENTS-1:0]                            waiting;
  wr_req_t  [WR_CLIENTS-1:0]                            waiting_req;
  logic     [WR_CLIENTS-1:0][    FILL_W-1:0]            waiting_beats;
  logic     [WR_CLIENTS-1:0]                            waiting_fits;
  logic     [WR_CLIENTS-1:0]                            accepted;
  logic     [  CLIENT_W-1:0]                            grant;
  logic     [WR_CLIENTS-1:0]                            grant_vec;
  logic                                                 grant_any;
  burst_t                                               grant_burst;
  logic     [    FILL_W-1:0]                            grant_beats;
  logic                                                 grant_fits;
  logic                                                 accept;
  logic     [    FILL_W-1:0]                            reserved_keep;
  logic     [    FILL_W-1:0]                            reserved_grant;

  // Request queue and collection
  burst_t   [ REQ_DEPTH-1:0]                            req_mem_r;
  logic     [ REQ_PTR_W-1:0]                            req_wr_ptr_r;
  logic     [ REQ_PTR_W-1:0]                            req_rd_ptr_r;
  logic     [ REQ_CNT_W-1:0]                            req_count_r;
  logic                                                 req_q_pop;
  logic     [ REQ_DEPTH-1:0]                            req_free;
  logic                                                 req_q_ready;
  logic                                                 req_q_valid;
  burst_t                                               req_q_head;
  logic     [ AXI_LEN_W-1:0]                            beat_idx_r;
  logic                                                 collect;
  logic                                                 collect_last;
  logic                                                 collect_blocked;
  logic                                                 collect_open;

  // Address queue and AW register
  logic                                                 awq_ready;
  logic                                                 awq_valid;
  burst_t                                               awq_head;
  logic                                                 aw_load;
  logic                                                 aw_valid_r;
  burst_t                                               aw_r;

  // Beat buffer
  // Written and read in the same cycle, so the buffer is a register file, not a RAM
  buf_ent_t [ BUF_DEPTH-1:0]                            buf_r;
  logic     [     PTR_W-1:0]                            wr_ptr_r;
  logic     [     PTR_W-1:0]                            rd_ptr_r;
  logic     [     PTR_W-1:0]                            commit_ptr_r;
  logic     [    FILL_W-1:0]                            reserved_r;
  logic     [    FILL_W-1:0]                            committed_r;
  logic     [    FILL_W-1:0]                            written_r;
  logic     [    FILL_W-1:0]                            aw_beats;
  buf_ent_t [  2**PTR_W-1:0]                            buf_padded;
  buf_ent_t                                             w_head;
  logic     [     CNT_W-1:0]                            w_bursts_r;
  logic                                                 w_fire;

  // Per-client accounting
  logic     [WR_CLIENTS-1:0][     CNT_W-1:0]            queued_r;
  logic     [WR_CLIENTS-1:0][     CNT_W-1:0]            issued_r;
  logic     [WR_CLIENTS-1:0][     CNT_W-1:0]            queued_nxt;
  logic     [WR_CLIENTS-1:0][     CNT_W-1:0]            issued_nxt;
  logic     [     CNT_W-1:0]                            issued_total_r;
  logic     [     CNT_W-1:0]                            issued_total_nxt;
  logic     [           1:0][WR_CLIENTS-1:0][CNT_W-1:0] queued_opt;
  logic     [           1:0][WR_CLIENTS-1:0][CNT_W-1:0] queued_more_opt;
  logic     [           1:0][WR_CLIENTS-1:0][CNT_W-1:0] issued_opt;
  logic     [           1:0][     CNT_W-1:0]            issued_total_opt;
  logic     [           1:0][WR_CLIENTS-1:0]            pending_opt;
  logic     [           1:0]                            idle_opt;
  logic     [WR_CLIENTS-1:0]                            pending_r;
  logic                                                 idle_r;
  logic                                                 b_fire;
  logic     [WR_CLIENTS-1:0]                            done_r;
  logic     [WR_CLIENTS-1:0]                            done_err_r;
  logic                                                 err_r;

  // Take a request into its client's slot whenever the slot is free. The ready is a register,
  // because a path from a client's valid to its ready cannot meet the port budgets.
  assign taken = i_req_valid & req_ready_r;

  always_comb begin
    for (int client = 0; client < WR_CLIENTS; client++) begin
      waiting[client]     = held_r[client] || taken[client];
      waiting_req[client] = held_r[client] ? held_req_r[client] : i_req[client];
    end
  end

  // Round-robin grant over the waiting requests
  ty_rr_arb #(
    .CLIENTS(WR_CLIENTS)
  ) u_arb (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_request    (waiting),
    .o_grant      (grant),
    .o_grant_valid(grant_any),
    .i_accept     (accept),
    .o_accepted   (accepted)
  );

  // Decode the grant by comparison, so that no index passes the client count
  always_comb begin
    for (int client = 0; client < WR_CLIENTS; client++) begin
      grant_vec[client] = (grant == CLIENT_W'(client));
    end
  end

  // Reserve room for every beat at acceptance. Each client's room check runs beside the grant,
  // because after it the check would miss the clock.
  always_comb begin
    for (int client = 0; client < WR_CLIENTS; client++) begin
      waiting_beats[client] = FILL_W'(waiting_req[client].len) + 1'b1;
      waiting_fits[client]  = ({1'b0, reserved_r} + {1'b0, waiting_beats[client]}) <=
                              (FILL_W + 1)'(BUF_DEPTH);
    end
  end

  // Select the granted request
  always_comb begin
    grant_beats        = '0;
    grant_burst.client = grant;
    grant_burst.addr   = '0;
    grant_burst.len    = '0;
    for (int client = 0; client < WR_CLIENTS; client++) begin
      if (grant_vec[client]) begin
        grant_beats |= waiting_beats[client];
        grant_burst.addr |= waiting_req[client].addr;
        grant_burst.len |= waiting_req[client].len;
      end
    end
  end

  assign grant_fits = |(grant_vec & waiting_fits);
  assign accept = grant_any && grant_fits && req_q_ready && !i_flush;

  // A flush drops the requests in the slots, like those in the request queue, and also those
  // taken while it is high, whose clients are flushed with it. The ready stays high through the
  // flush, so that the status write that follows it is taken at once.
  assign held_nxt = i_flush ? '0 : waiting & ~accepted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= '0;
      req_ready_r <= '0;
    end else begin
      held_r      <= held_nxt;
      req_ready_r <= ~held_nxt;
    end
  end

  // Capture each request until its slot is held
  always_ff @(posedge i_clk) begin
    for (int client = 0; client < WR_CLIENTS; client++) begin
      if (!held_r[client]) held_req_r[client] <= i_req[client];
    end
  end

  assign o_req_ready = req_ready_r;

  // Request queue in flops. A free entry captures the granted burst in every cycle, so that the
  // acceptance, which arrives late, moves only the pointers and not the entry enables.
  assign req_q_ready = (req_count_r != REQ_CNT_W'(REQ_DEPTH));
  assign req_q_valid = (req_count_r != '0);
  assign req_q_head  = req_mem_r[req_rd_ptr_r];
  assign req_q_pop   = collect && collect_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      req_wr_ptr_r <= '0;
      req_rd_ptr_r <= '0;
      req_count_r  <= '0;
    end else begin
      if (accept) req_wr_ptr_r <= req_wr_ptr_r + 1'b1;
      if (req_q_pop) req_rd_ptr_r <= req_rd_ptr_r + 1'b1;
      req_count_r <= req_count_r + REQ_CNT_W'(accept) - REQ_CNT_W'(req_q_pop);
    end
  end

  always_comb begin
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      req_free[entry] = (req_count_r == '0) ||
                        (req_count_r == REQ_CNT_W'(1) && req_rd_ptr_r != REQ_PTR_W'(entry));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      if (req_free[entry]) req_mem_r[entry] <= grant_burst;
    end
  end

  // Collect the beats of the oldest accepted burst
  assign collect_last    = (beat_idx_r == req_q_head.len);
  assign collect_blocked = collect_last && !awq_ready;

  // A beat taken in the first flush cycle is dropped with its burst
  assign collect_open = req_q_valid && !collect_blocked;
  assign collect = collect_open && i_beat_valid[req_q_head.client];

  always_comb begin
    for (int client = 0; client < WR_CLIENTS; client++) begin
      o_beat_ready[client] = collect_open && (req_q_head.client == CLIENT_W'(client));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_idx_r <= '0;
    end else if (collect) begin
      beat_idx_r <= collect_last ? '0 : beat_idx_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (collect) begin
      buf_r[wr_ptr_r].data <= i_beat[req_q_head.client].data;
      buf_r[wr_ptr_r].strb <= i_beat[req_q_head.client].strb;
      buf_r[wr_ptr_r].last <= collect_last;
    end
  end

  // Queue the address once the whole burst is buffered
  ty_fifo #(
    .DATA_W($bits(burst_t)),
    .DEPTH (AWQ_DEPTH)
  ) u_aw_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(i_flush),
    .i_valid(collect && collect_last),
    .o_ready(awq_ready),
    .i_data (req_q_head),
    .o_valid(awq_valid),
    .i_ready(aw_load),
    .o_data (awq_head),
    // verilator lint_off PINCONNECTEMPTY
    // Occupancy is tracked by the reservation pointers instead
    .o_count()
    // verilator lint_on PINCONNECTEMPTY
  );

  // Issue the address; a burst loaded here is committed and survives a flush
  assign aw_load = awq_valid && (!aw_valid_r || i_m_axi_awready) && !i_flush &&
                   (issued_total_r < CNT_W'(MAX_OUTSTANDING));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_load) begin
      aw_valid_r <= 1'b1;
    end else if (i_m_axi_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) aw_r <= awq_head;
  end

  assign o_m_axi_awvalid = aw_valid_r && i_rst_n;
  assign o_m_axi_awid    = AXI_ID_W'(aw_r.client);
  assign o_m_axi_awaddr  = aw_r.addr;
  assign o_m_axi_awlen   = aw_r.len;
  assign o_m_axi_awsize  = SIZE_32B;
  assign o_m_axi_awburst = BURST_INCR;

  // Buffer pointers and counts; a flush drops the beats of uncommitted bursts
  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] ptr, logic [FILL_W-1:0] step);
    logic [FILL_W:0] sum;
    sum = {1'b0, FILL_W'(ptr)} + {1'b0, step};
    return (sum >= (FILL_W + 1)'(BUF_DEPTH)) ? PTR_W'(sum - (FILL_W + 1)'(BUF_DEPTH)) : PTR_W'(sum);
  endfunction

  assign aw_beats = FILL_W'(awq_head.len) + 1'b1;
  assign reserved_keep = reserved_r - FILL_W'(w_fire);
  assign reserved_grant = reserved_keep + grant_beats;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      commit_ptr_r <= '0;
      reserved_r   <= '0;
      committed_r  <= '0;
      written_r    <= '0;
    end else begin
      if (w_fire) rd_ptr_r <= advance(rd_ptr_r, FILL_W'(1));
      if (aw_load) commit_ptr_r <= advance(commit_ptr_r, aw_beats);
      committed_r <= committed_r + (aw_load ? aw_beats : '0) - FILL_W'(w_fire);
      if (i_flush) begin
        wr_ptr_r   <= commit_ptr_r;
        reserved_r <= committed_r - FILL_W'(w_fire);
        written_r  <= committed_r - FILL_W'(w_fire);
      end else begin
        if (collect) wr_ptr_r <= advance(wr_ptr_r, FILL_W'(1));
        reserved_r <= accept ? reserved_grant : reserved_keep;
        written_r  <= written_r + FILL_W'(collect) - FILL_W'(w_fire);
      end
    end
  end

  // Stream W for committed bursts, back to back
  // Read through a copy padded to the pointer's range, because pointers past the buffer never occur but would read x
  assign buf_padded = (2 ** PTR_W * $bits(buf_ent_t))'(buf_r);
  assign w_head = buf_padded[rd_ptr_r];
  assign w_fire = o_m_axi_wvalid && i_m_axi_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_bursts_r <= '0;
    end else begin
      w_bursts_r <= w_bursts_r + CNT_W'(aw_load) - CNT_W'(w_fire && w_head.last);
    end
  end

  assign o_m_axi_wvalid = (w_bursts_r != '0) && i_rst_n;
  assign o_m_axi_wdata = w_head.data;
  assign o_m_axi_wstrb = w_head.strb;
  assign o_m_axi_wlast = w_head.last;

  // Route responses by ID
  assign o_m_axi_bready = i_rst_n;
  assign b_fire = i_m_axi_bvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r     <= '0;
      done_err_r <= '0;
      err_r      <= 1'b0;
    end else begin
      for (int client = 0; client < WR_CLIENTS; client++) begin
        done_r[client]     <= b_fire && (i_m_axi_bid == AXI_ID_W'(client));
        done_err_r[client] <= b_fire && (i_m_axi_bid == AXI_ID_W'(client)) && i_m_axi_bresp[1];
      end
      err_r <= b_fire && i_m_axi_bresp[1];
    end
  end

  assign o_done     = done_r;
  assign o_done_err = done_err_r;
  assign o_err      = err_r;

  // Count each client's bursts from acceptance to response. Both outcomes of the AW slot and of
  // the acceptance are counted, and aw_load and accepted pick one at the registers, because
  // AWREADY arrives from the port late in the cycle and the acceptance follows the grant.
  always_comb begin
    for (int load = 0; load < 2; load++) begin
      issued_total_opt[load] = issued_total_r + CNT_W'(load) - CNT_W'(b_fire);
      for (int client = 0; client < WR_CLIENTS; client++) begin
        queued_opt[load][client] = queued_r[client];
        issued_opt[load][client] = issued_r[client];
        if ((load == 1) && awq_head.client == CLIENT_W'(client)) begin
          queued_opt[load][client] -= 1'b1;
          issued_opt[load][client] += 1'b1;
        end
        if (b_fire && i_m_axi_bid == AXI_ID_W'(client)) issued_opt[load][client] -= 1'b1;
        if (i_flush) queued_opt[load][client] = '0;
        queued_more_opt[load][client] = queued_opt[load][client] + 1'b1;
        pending_opt[load][client] = (queued_opt[load][client] != '0) ||
                                    (issued_opt[load][client] != '0);
      end
      idle_opt[load] = (queued_opt[load] == '0) && (issued_total_opt[load] == '0);
    end
  end

  always_comb begin
    for (int client = 0; client < WR_CLIENTS; client++) begin
      queued_nxt[client] = accepted[client] ? queued_more_opt[aw_load][client] :
                                              queued_opt[aw_load][client];
    end
  end

  assign issued_nxt       = issued_opt[aw_load];
  assign issued_total_nxt = issued_total_opt[aw_load];

  // A waiting request is either accepted or held, and pending either way
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r       <= '0;
      issued_r       <= '0;
      issued_total_r <= '0;
      pending_r      <= '0;
      idle_r         <= 1'b1;
    end else begin
      queued_r       <= queued_nxt;
      issued_r       <= issued_nxt;
      issued_total_r <= issued_total_nxt;
      pending_r      <= pending_opt[aw_load] | (i_flush ? '0 : waiting);
      idle_r         <= idle_opt[aw_load] && (i_flush || waiting == '0);
    end
  end

  assign o_pending = pending_r;
  assign o_idle    = idle_r;

`ifndef SYNTHESIS
  function automatic logic crosses_4k(logic [11:0] offset, logic [AXI_LEN_W-1:0] len);
    logic [BURST_BYTES_W-1:0] end_byte;
    end_byte = BURST_BYTES_W'(offset) + (BURST_BYTES_W'(len) + 1'b1) * BURST_BYTES_W'(AXI_BEAT_BYTES);
    return end_byte > BURST_BYTES_W'(PAGE_4K);
  endfunction

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_client_checks
    a_req_no_4k_cross :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid[c] |-> !crosses_4k(
      i_req[c].addr[11:0], i_req[c].len
    ));
    a_req_max_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[c] |-> i_req[c].len < AXI_LEN_W'(WR_MAX_BEATS));
    a_req_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[c] |-> i_req[c].addr[4:0] == '0);
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_req_valid[c] && !o_req_ready[c] |=> i_req_valid[c] && $stable(
      i_req[c]
    ));
    a_held_not_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[c] |-> !o_req_ready[c]);
    a_taken_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken[c] && !accepted[c] && !i_flush |=> held_r[c] && held_req_r[c] == $past(
      i_req[c]
    ));
    a_held_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r[c] && !accepted[c] && !i_flush |=> held_r[c] && $stable(
      held_req_r[c]
    ));
    a_held_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[c] |-> o_pending[c]);
    a_beat_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_beat_valid[c] && !o_beat_ready[c] |=> i_beat_valid[c] && $stable(
      i_beat[c]
    ));
    a_response_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_axi_bvalid && i_m_axi_bid == AXI_ID_W'(c) |-> issued_r[c] != '0);
  end

  a_one_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(accepted));
  a_flush_drops_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> held_r == '0);
  a_req_q_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_count_r <= REQ_CNT_W'(REQ_DEPTH) &&
    req_wr_ptr_r == REQ_PTR_W'(req_rd_ptr_r + REQ_PTR_W'(req_count_r)));
  a_req_q_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_flush && req_q_valid && !req_q_pop |=> req_q_valid && $stable(
    req_q_head
  ));
  a_beat_last_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    collect |-> i_beat[req_q_head.client].last == collect_last);
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(
    aw_r
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid && $stable(
    w_head
  ));
  a_buffer_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserved_r <= FILL_W'(BUF_DEPTH) && written_r <= reserved_r && committed_r <= written_r);
  a_committed_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_axi_wvalid |-> committed_r != '0);
  a_bid_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_axi_bvalid |-> i_m_axi_bid < AXI_ID_W'(WR_CLIENTS));
  a_issued_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issued_total_r <= CNT_W'(MAX_OUTSTANDING));
`endif

endmodule
