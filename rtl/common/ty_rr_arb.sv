// Round-robin arbiter

module ty_rr_arb #(
  parameter int unsigned CLIENTS  = 4,
  parameter int unsigned CLIENT_W = $clog2(CLIENTS)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  input  logic [ CLIENTS-1:0] i_request,
  output logic [CLIENT_W-1:0] o_grant,
  output logic                o_grant_valid,
  input  logic                i_accept,
  output logic [ CLIENTS-1:0] o_accepted
);

  logic [CLIENT_W-1:0] prio_r;

  // Grant the first request at or after the priority pointer
  always_comb begin
    o_grant       = '0;
    o_grant_valid = 1'b0;
    for (int step = CLIENTS - 1; step >= 0; step--) begin
      int unsigned position;
      position = int'(prio_r) + step;
      if (position >= CLIENTS) position -= CLIENTS;
      for (int client = 0; client < CLIENTS; client++) begin
        if (position == client && i_request[client]) begin
          o_grant       = CLIENT_W'(client);
          o_grant_valid = 1'b1;
        end
      end
    end
  end

  // Decode the accepted client by comparison, so that no index passes the client count
  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      o_accepted[client] = i_accept && (o_grant == CLIENT_W'(client));
    end
  end

  // Move the pointer past the accepted client
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= '0;
    end else if (i_accept) begin
      prio_r <= (o_grant == CLIENT_W'(CLIENTS - 1)) ? '0 : o_grant + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_accept_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> o_grant_valid);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid |-> (i_request[o_grant] && 32'(o_grant) < CLIENTS));
  a_grant_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid == (|i_request));
  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(prio_r) < CLIENTS);
  a_one_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_accepted));
`endif

endmodule
