// K or V gather of selected points

module ty_kvc_gather
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input  logic        i_job_valid,
    output logic        o_job_ready,
    input  gather_job_t i_job,

    input  logic [  KVC_SLOTS-1:0]               i_kv_ready,
    input  logic [BANK_GROUPS-1:0]               i_bank_busy,
    output logic [BANK_GROUPS-1:0]               o_rd_en,
    output logic [BANK_GROUPS-1:0][KV_ROW_W-1:0] o_rd_row,
    input  row_t [BANK_GROUPS-1:0]               i_rd_data,

    output logic     o_beat_valid,
    input  logic     i_beat_ready,
    output kv_beat_t o_beat,

    output logic o_done,
    output logic o_starved
);

  localparam int unsigned LANE_W = $clog2(GATHER_POINTS + 1);
  localparam int unsigned AHEAD = 2 * GATHER_POINTS;

  typedef logic [BANK_GROUP_W-1:0] bank_group_t;

  typedef struct packed {
    query_idx_t                             qidx;
    logic                                   first;
    logic                                   last;
    logic [GATHER_POINTS-1:0]               valid;
    bank_group_t [GATHER_POINTS-1:0]        group;
    logic [GATHER_POINTS-1:0][OFFSET_W-1:0] off;
  } lane_meta_t;

  // Selection being gathered
  logic                            active_r;
  query_idx_t                      qidx_r;
  logic        [    SEL_CNT_W-1:0] left_r;
  logic                            first_r;
  gather_ent_t [        MAX_K-1:0] ent_r;
  logic        [GATHER_POINTS-1:0] ready_r;
  logic        [        AHEAD-1:0] ready_ahead;
  logic        [GATHER_POINTS-1:0] ready_load;
  logic        [    SEL_CNT_W-1:0] left_less   [GATHER_POINTS+1];

  logic        [GATHER_POINTS-1:0] avail;
  logic        [GATHER_POINTS-1:0] take;
  bank_group_t [GATHER_POINTS-1:0] group;
  logic        [       LANE_W-1:0] taken;
  logic                            empty;
  logic                            last;
  logic                            issue;

  // Read results wait at the bank outputs
  logic                            p_valid_r;
  lane_meta_t                      p_meta_r;
  logic                            p_ready;
  logic                            out_valid_r;
  logic                            out_free;

  // Take the next points in order while their bank groups differ. Every point ahead of a taken
  // one is taken too, so each point is compared with all points ahead of it, in parallel.
  always_comb begin
    logic chain;
    for (int i = 0; i < GATHER_POINTS; i++) group[i] = bank_group(ent_r[i].slot, ent_r[i].pos);
    chain = 1'b1;
    taken = '0;
    for (int i = 0; i < GATHER_POINTS; i++) begin
      avail[i] = SEL_CNT_W'(i) < left_r && ready_r[i] && !i_bank_busy[group[i]];
      for (int j = 0; j < i; j++) avail[i] = avail[i] && group[i] != group[j];
      take[i] = chain && avail[i];
      chain   = take[i];
      if (take[i]) taken = LANE_W'(i + 1);
    end
  end

  assign empty   = left_r == '0;
  assign last    = empty || SEL_CNT_W'(taken) == left_r;
  assign p_ready = !p_valid_r || out_free;
  assign issue   = active_r && p_ready && (empty || take[0]);
  assign o_job_ready = !active_r;

  always_comb begin
    for (int g = 0; g < BANK_GROUPS; g++) begin
      o_rd_en[g]  = 1'b0;
      o_rd_row[g] = '0;
      for (int i = 0; i < GATHER_POINTS; i++) begin
        if (take[i] && group[i] == bank_group_t'(g)) begin
          o_rd_en[g]  = issue;
          o_rd_row[g] = bank_row(ent_r[i].slot, ent_r[i].pos);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      active_r <= 1'b0;
    end else if (!active_r) begin
      active_r <= i_job_valid;
    end else if (issue && last) begin
      active_r <= 1'b0;
    end
  end

  // Look up KV ready a cycle ahead for the points that the next issue can reach. A selected slot
  // stays pinned, so its ready bit never falls during the gather and a late copy only waits.
  always_comb begin
    for (int m = 0; m < AHEAD; m++) ready_ahead[m] = i_kv_ready[ent_r[m].slot];
    for (int j = 0; j < GATHER_POINTS; j++) ready_load[j] = i_kv_ready[i_job.ent[j].slot];
  end

  // Form every remaining count ahead of the take chain
  always_comb begin
    for (int t = 0; t <= GATHER_POINTS; t++) left_less[t] = left_r - SEL_CNT_W'(t);
  end

  // Load the job whenever idle, so that the job valid only starts the gather and stays off the
  // wide entry registers
  always_ff @(posedge i_clk) begin
    if (!active_r) begin
      qidx_r  <= i_job.qidx;
      left_r  <= i_job.n_sel;
      first_r <= 1'b1;
      ent_r   <= i_job.ent;
      ready_r <= ready_load;
    end else if (issue) begin
      left_r  <= left_less[taken];
      first_r <= 1'b0;
      for (int j = 0; j < MAX_K; j++) begin
        ent_r[j] <= (j + int'(taken) < MAX_K) ? ent_r[j+int'(taken)] : ent_r[j];
      end
      for (int j = 0; j < GATHER_POINTS; j++) ready_r[j] <= ready_ahead[j+int'(taken)];
    end else begin
      ready_r <= ready_ahead[GATHER_POINTS-1:0];
    end
  end

  // Report the last read a cycle late, to keep the take chain off the query counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) o_done <= 1'b0;
    else o_done <= issue && last;
  end

  // Count cycles lost to fill writes; a long wait holds back new fills
  logic [STARVE_W-1:0] wait_r;
  logic                bank_wait;

  assign bank_wait = active_r && p_ready && !empty && i_kv_ready[ent_r[0].slot]
                  && i_bank_busy[group[0]];
  assign o_starved = wait_r == STARVE_W'(GATHER_PATIENCE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wait_r <= '0;
    end else if (!bank_wait) begin
      wait_r <= '0;
    end else if (!o_starved) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // Result stage and output register
  assign out_free = !out_valid_r || i_beat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      p_valid_r   <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (p_ready) p_valid_r <= issue;
      if (out_free) out_valid_r <= p_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      p_meta_r.qidx  <= qidx_r;
      p_meta_r.first <= first_r;
      p_meta_r.last  <= last;
      p_meta_r.valid <= take;
      p_meta_r.group <= group;
      for (int i = 0; i < GATHER_POINTS; i++) p_meta_r.off[i] <= ent_r[i].off;
    end
    if (out_free && p_valid_r) begin
      o_beat.qidx  <= p_meta_r.qidx;
      o_beat.first <= p_meta_r.first;
      o_beat.last  <= p_meta_r.last;
      o_beat.valid <= p_meta_r.valid;
      o_beat.off   <= p_meta_r.off;
      for (int i = 0; i < GATHER_POINTS; i++) o_beat.row[i] <= i_rd_data[p_meta_r.group[i]];
    end
  end

  assign o_beat_valid = out_valid_r;

`ifndef SYNTHESIS
  // Once new fills are held back, the outstanding ones send at most four beats each to the
  // K or the V banks of one bank group
  int unsigned wait_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !bank_wait) wait_run_r <= 0;
    else wait_run_r <= wait_run_r + 1;
  end

  a_bank_wait_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    wait_run_r <= GATHER_PATIENCE + 4 * FILL_IDS + 2);
  a_beat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ));
  a_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    issue && take[0] |-> i_kv_ready[ent_r[0].slot]);
  for (genvar j = 0; j < GATHER_POINTS; j++) begin : g_ready_check
    a_ready_late :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      active_r && SEL_CNT_W'(j) < left_r && ready_r[j] |-> i_kv_ready[ent_r[j].slot]);
  end
  a_read_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) (o_rd_en & i_bank_busy) == '0);
`endif

endmodule
