// Release list shape invariants

module fv_lru_shape
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
#(
  localparam int unsigned NODES = KVC_SLOTS + 1
) (
  input  logic [NODES-1:0][NODE_W-1:0]           i_next,
  input  logic [NODES-1:0][NODE_W-1:0]           i_prev,
  input  logic [KVC_SLOTS-1:0]                   i_linked,
  input  logic [KVC_SLOTS-1:0]                   i_listed,
  input  logic [KVC_SLOTS-1:0]                   i_head_hot,
  input  logic [NODES-1:0]                       i_tail_hot,
  input  logic                                   i_empty,
  input  logic [2:0]                             i_link_valid,
  input  logic [2:0][SLOT_W-1:0]                 i_link_slot,
  input  logic [2:0][KVC_SLOTS-1:0]              i_link_hot,
  input  logic [FRONT-1:0]                       i_front_valid,
  input  logic [FRONT-1:0][SLOT_W-1:0]           i_front_slot,
  input  logic [FRONT-1:0][KVC_SLOTS-1:0]        i_front_hot,
  input  logic [1:0][2:0]                        i_q_count,
  input  logic [1:0][1:0]                        i_q_rd,
  input  logic [1:0][1:0]                        i_q_wr,
  input  logic [1:0][UNLINK_DEPTH-1:0][SLOT_W-1:0] i_q_mem,
  input  logic [1:0]                             i_push_valid,
  input  logic [1:0][SLOT_W-1:0]                 i_push_slot,
  input  logic                                   i_unlink_valid,
  input  logic [SLOT_W-1:0]                      i_unlink_slot,
  input  logic [KVC_SLOTS-1:0]                   i_unlink_hot,
  output logic [KVC_SLOTS-1:0]                   o_listable,
  output logic [KVC_SLOTS-1:0]                   o_free,
  output logic [KVC_SLOTS-1:0]                   o_queued,
  output logic                                   o_ok
);

  localparam logic [NODE_W-1:0] SENTINEL = NODE_W'(KVC_SLOTS);

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [KVC_SLOTS-1:0] slot_vec_t;

  slot_vec_t staged;
  slot_vec_t in_front;
  logic      ring_ok;
  logic      stage_ok;
  logic      queue_ok;

  // Walk the ring from the sentinel, which must close after the linked slots
  always_comb begin
    node_t     at;
    node_t     step_to;
    node_t     back;
    logic      closed;
    slot_vec_t seen;
    at      = SENTINEL;
    closed  = 1'b0;
    seen    = '0;
    ring_ok = 1'b1;
    for (int step = 0; step < NODES; step++) begin
      if (!closed) begin
        step_to = SENTINEL;
        for (int n = 0; n < NODES; n++) if (at == node_t'(n)) step_to = i_next[n];
        if (step_to == SENTINEL) begin
          closed  = 1'b1;
          ring_ok = ring_ok && i_prev[KVC_SLOTS] == at;
        end else if (step_to > SENTINEL || seen[step_to[SLOT_W-1:0]]) begin
          ring_ok = 1'b0;
        end else begin
          back = SENTINEL;
          for (int n = 0; n < KVC_SLOTS; n++) if (step_to == node_t'(n)) back = i_prev[n];
          ring_ok = ring_ok && back == at;
          seen[step_to[SLOT_W-1:0]] = 1'b1;
          at = step_to;
        end
      end
    end
    ring_ok = ring_ok && closed && seen == i_linked && i_empty == (i_linked == '0) &&
              i_head_hot == (i_empty ? '0 : slot_vec_t'(1) << i_next[KVC_SLOTS]) &&
              i_tail_hot == (NODES'(1) << i_prev[KVC_SLOTS]);
  end

  // Collect the staged appends and the front entries
  always_comb begin
    staged   = '0;
    stage_ok = 1'b1;
    for (int k = 0; k < 3; k++) begin
      if (i_link_valid[k]) begin
        stage_ok = stage_ok && !staged[i_link_slot[k]] &&
                   i_link_hot[k] == slot_vec_t'(1) << i_link_slot[k];
        staged[i_link_slot[k]] = 1'b1;
      end
    end
    in_front = '0;
    for (int f = 0; f < FRONT; f++) begin
      stage_ok = stage_ok &&
                 i_front_hot[f] == (i_front_valid[f] ? slot_vec_t'(1) << i_front_slot[f] : '0);
      if (i_front_valid[f]) begin
        stage_ok = stage_ok && !in_front[i_front_slot[f]];
        in_front[i_front_slot[f]] = 1'b1;
      end
    end
    stage_ok = stage_ok && (!i_front_valid[1] || i_front_valid[0]);
  end

  // Collect the queued unlinks, each slot once
  always_comb begin
    logic [SLOT_W-1:0] entry;
    o_queued = '0;
    queue_ok = 1'b1;
    for (int i = 0; i < 2; i++) begin
      queue_ok = queue_ok && i_q_count[i] <= 3'(UNLINK_DEPTH) &&
                 i_q_wr[i] == 2'(i_q_rd[i] + i_q_count[i]);
      for (int j = 0; j < UNLINK_DEPTH; j++) begin
        if (3'(j) < i_q_count[i]) begin
          entry = i_q_mem[i][2'(i_q_rd[i] + 2'(j))];
          queue_ok = queue_ok && !o_queued[entry];
          o_queued[entry] = 1'b1;
        end
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (i_push_valid[i]) begin
        queue_ok = queue_ok && !o_queued[i_push_slot[i]] && i_q_count[i] < 3'(UNLINK_DEPTH);
        o_queued[i_push_slot[i]] = 1'b1;
      end
    end
    if (i_unlink_valid) begin
      queue_ok = queue_ok && !o_queued[i_unlink_slot] && i_linked[i_unlink_slot] &&
                 i_unlink_hot == slot_vec_t'(1) << i_unlink_slot;
      o_queued[i_unlink_slot] = 1'b1;
    end
  end

  // Every slot sits in one place: the ring, the append stage or the front
  assign o_listable = i_linked | staged;
  assign o_free     = i_listed | in_front;
  assign o_ok = ring_ok && stage_ok && queue_ok && (i_linked & staged) == '0 &&
                (in_front & o_listable) == '0 && (i_listed & ~o_listable) == '0 &&
                (o_listable & ~i_listed) == o_queued;

endmodule
