// AXI4 read master

module ty_axi_rd
  import ty_pta_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,

  // Read clients
  input  logic     [RD_CLIENTS-1:0] i_req_valid,
  output logic     [RD_CLIENTS-1:0] o_req_ready,
  input  rd_req_t  [RD_CLIENTS-1:0] i_req,
  output logic     [RD_CLIENTS-1:0] o_beat_valid,
  output rd_beat_t                  o_beat,
  output logic                      o_idle,
  output logic                      o_err,

  // AR channel
  output logic                  o_m_axi_arvalid,
  input  logic                  i_m_axi_arready,
  output logic [  AXI_ID_W-1:0] o_m_axi_arid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_araddr,
  output logic [           7:0] o_m_axi_arlen,
  output logic [           2:0] o_m_axi_arsize,
  output logic [           1:0] o_m_axi_arburst,

  // R channel
  input  logic                  i_m_axi_rvalid,
  output logic                  o_m_axi_rready,
  input  logic [  AXI_ID_W-1:0] i_m_axi_rid,
  input  logic [AXI_DATA_W-1:0] i_m_axi_rdata,
  // SLVERR and DECERR both set bit 1, so bit 0 is not needed
  // verilator lint_off UNUSEDSIGNAL
  input  logic [           1:0] i_m_axi_rresp,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                  i_m_axi_rlast
);

  localparam int unsigned OUTSTANDING_W = 10;
  localparam int unsigned BURST_BYTES_W = 13;
  localparam int unsigned PAGE_4K = 4096;
  localparam logic [2:0] SIZE_32B = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    addr_t                addr;
    logic [AXI_LEN_W-1:0] len;
  } ar_t;

  logic     [   RD_CLIENTS-1:0] req_ready_r;
  logic     [   RD_CLIENTS-1:0] taken;
  logic     [   RD_CLIENTS-1:0] held_r;
  logic     [   RD_CLIENTS-1:0] held_nxt;
  ar_t      [   RD_CLIENTS-1:0] held_ar_r;
  ar_t      [   RD_CLIENTS-1:0] request_ar;
  logic     [   RD_CLIENTS-1:0] waiting;
  ar_t      [   RD_CLIENTS-1:0] waiting_ar;
  logic     [   RD_CLIENTS-1:0] issued;
  logic     [   RD_CLIENTS-1:0] after_r;
  logic     [   RD_CLIENTS-1:0] waiting_after;
  logic     [   RD_CLIENTS-1:0] grant;
  logic                         grant_any;
  ar_t                          grant_ar;
  logic                         ar_in_ready;
  logic                         ar_valid;
  ar_t                          ar;
  logic                         issue;
  logic     [OUTSTANDING_W-1:0] outstanding_r;
  logic     [OUTSTANDING_W-1:0] outstanding_nxt;
  logic                         idle_r;
  logic                         r_last_fire;
  logic     [   RD_CLIENTS-1:0] r_owner;
  logic     [   RD_SUBID_W-1:0] r_sub_id;
  logic     [   RD_CLIENTS-1:0] beat_valid_r;
  rd_beat_t                     beat_r;
  logic                         err_r;

  // Take a request into its client's slot whenever the slot is free. The ready is a register,
  // because a path from a client's valid to its ready cannot meet the port budgets. A taken
  // request goes to AR in the same cycle if it wins the grant, so the AR timing is that of a
  // direct grant.
  assign taken = i_req_valid & req_ready_r;

  // Form each client's AR ahead of the grant, so that the ID add stays off the grant path
  always_comb begin
    for (int client = 0; client < RD_CLIENTS; client++) begin
      request_ar[client].id   = rd_id_base(client) + AXI_ID_W'(i_req[client].sub_id);
      request_ar[client].addr = i_req[client].addr;
      request_ar[client].len  = i_req[client].len;
      waiting[client]         = held_r[client] || taken[client];
      waiting_ar[client]      = held_r[client] ? held_ar_r[client] : request_ar[client];
    end
  end

  // Round-robin grant over the waiting requests: the first one after the client served last,
  // found on one-hot vectors. The grant is written out here, not taken from ty_rr_arb, because
  // it runs from the client valids to the AR slice within the input budget.
  function automatic logic [RD_CLIENTS-1:0] first_one(logic [RD_CLIENTS-1:0] vector);
    logic [RD_CLIENTS-1:0] first;
    for (int client = 0; client < RD_CLIENTS; client++) begin
      first[client] = vector[client] && !(|(vector & ((RD_CLIENTS'(1) << client) - 1'b1)));
    end
    return first;
  endfunction

  assign waiting_after = waiting & after_r;
  assign grant_any     = |waiting;
  assign grant         = (waiting_after != '0) ? first_one(waiting_after) : first_one(waiting);

  // Move the priority past the client served
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r <= '1;
    end else if (issue) begin
      for (int client = 0; client < RD_CLIENTS; client++) begin
        after_r[client] <= |(grant & ((RD_CLIENTS'(1) << client) - 1'b1));
      end
    end
  end

  // Select the granted request
  always_comb begin
    grant_ar = '0;
    for (int client = 0; client < RD_CLIENTS; client++) begin
      if (grant[client]) grant_ar |= waiting_ar[client];
    end
  end

  // Requests already taken are issued during a flush too, and the drain collects their data.
  // The flush stops new requests from the next cycle on.
  assign issue    = grant_any && ar_in_ready;
  assign issued   = issue ? grant : '0;
  assign held_nxt = waiting & ~issued;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= '0;
      req_ready_r <= '0;
    end else begin
      held_r      <= held_nxt;
      req_ready_r <= i_flush ? '0 : ~held_nxt;
    end
  end

  // Capture each request until its slot is held
  always_ff @(posedge i_clk) begin
    for (int client = 0; client < RD_CLIENTS; client++) begin
      if (!held_r[client]) held_ar_r[client] <= request_ar[client];
    end
  end

  assign o_req_ready = req_ready_r;

  // Register the AR channel; an address already offered is never withdrawn
  ty_skid #(
    .DATA_W($bits(ar_t))
  ) u_ar_slice (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(1'b0),
    .i_valid(issue),
    .o_ready(ar_in_ready),
    .i_data (grant_ar),
    .o_valid(ar_valid),
    .i_ready(i_m_axi_arready),
    .o_data (ar)
  );

  assign o_m_axi_arvalid = ar_valid && i_rst_n;
  assign o_m_axi_arid    = ar.id;
  assign o_m_axi_araddr  = ar.addr;
  assign o_m_axi_arlen   = ar.len;
  assign o_m_axi_arsize  = SIZE_32B;
  assign o_m_axi_arburst = BURST_INCR;
  assign o_m_axi_rready  = i_rst_n;

  // Count bursts from issue to their last beat
  assign r_last_fire = i_m_axi_rvalid && i_m_axi_rlast;
  assign outstanding_nxt = outstanding_r + OUTSTANDING_W'(issue) - OUTSTANDING_W'(r_last_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      idle_r        <= 1'b1;
    end else begin
      outstanding_r <= outstanding_nxt;
      idle_r        <= (outstanding_nxt == '0) && (held_nxt == '0);
    end
  end

  assign o_idle = idle_r;

  // Find the client that owns the ID
  always_comb begin
    r_owner  = '0;
    r_sub_id = '0;
    for (int client = 0; client < RD_CLIENTS; client++) begin
      if (i_m_axi_rid >= rd_id_base(
          client
        ) && {1'b0, i_m_axi_rid} < {1'b0, rd_id_base(
          client
        )} + (AXI_ID_W + 1)'(rd_id_count(
          client
        ))) begin
        r_owner[client] = 1'b1;
        r_sub_id = RD_SUBID_W'(i_m_axi_rid - rd_id_base(client));
      end
    end
  end

  // Deliver beats, none that arrive while flushing. A beat that arrived in the cycle before
  // a flush is delivered in its first cycle, where the flushed client drops it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= '0;
      err_r        <= 1'b0;
    end else begin
      beat_valid_r <= (i_m_axi_rvalid && !i_flush) ? r_owner : '0;
      err_r        <= i_m_axi_rvalid && i_m_axi_rresp[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_m_axi_rvalid) begin
      beat_r.data   <= i_m_axi_rdata;
      beat_r.sub_id <= r_sub_id;
      beat_r.last   <= i_m_axi_rlast;
      beat_r.err    <= i_m_axi_rresp[1];
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat       = beat_r;
  assign o_err        = err_r;

`ifndef SYNTHESIS
  function automatic logic crosses_4k(logic [11:0] offset, logic [AXI_LEN_W-1:0] len);
    logic [BURST_BYTES_W-1:0] end_byte;
    end_byte = BURST_BYTES_W'(offset) + (BURST_BYTES_W'(len) + 1'b1) * BURST_BYTES_W'(AXI_BEAT_BYTES);
    return end_byte > BURST_BYTES_W'(PAGE_4K);
  endfunction

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_client_checks
    a_req_no_4k_cross :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid[c] |-> !crosses_4k(
      i_req[c].addr[11:0], i_req[c].len
    ));
    a_req_max_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[c] |-> i_req[c].len < AXI_LEN_W'(AXI_MAX_BEATS));
    a_req_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[c] |-> i_req[c].addr[4:0] == '0);
    a_req_sub_id :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[c] |-> 32'(i_req[c].sub_id) < rd_id_count(
      c
    ));
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_req_valid[c] && !o_req_ready[c] |=> i_req_valid[c] && $stable(
      i_req[c]
    ));
    a_held_not_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[c] |-> !o_req_ready[c]);
    a_taken_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken[c] && !issued[c] |=> held_r[c] && held_ar_r[c] == $past(
      request_ar[c]
    ));
    a_held_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r[c] && !issued[c] |=> held_r[c] && $stable(
      held_ar_r[c]
    ));
  end

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid && !i_m_axi_arready |=> o_m_axi_arvalid && $stable(
    ar
  ));
  a_r_id_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_axi_rvalid |-> $onehot(r_owner));
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_axi_rvalid |-> outstanding_r != '0);
  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r != '1);
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(issued));
  a_grant_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_any |-> $onehot(
    grant
  ) && (grant & waiting) == grant);
  a_no_ready_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> o_req_ready == '0);
  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> held_r == '0);
`endif

endmodule
