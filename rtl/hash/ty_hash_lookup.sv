// Neighbor lookups, four a cycle, into two result buffers

module ty_hash_lookup
  import ty_pta_pkg::*;
  import ty_hash_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Group voxels
    input  logic       i_grp_valid,
    output logic       o_grp_ready,
    input  voxel_key_t i_grp_voxel,

    // Bucket memories, read only
    output logic        [        RAMS-1:0] o_ram_en,
    output ram_addr_t   [        RAMS-1:0] o_ram_addr,
    input  bucket_t     [        RAMS-1:0] i_ram_rdata,
    input  logic        [HASH_BUCKETS-1:0] i_written,
    input  hash_entry_t [  HASH_STASH-1:0] i_stash,

    // Results of the oldest complete group
    output logic                     o_res_valid,
    output voxel_hit_t [OFFSETS-1:0] o_res,
    input  logic                     i_res_done
);

  localparam int unsigned BUFS = 2;
  localparam logic signed [COORD_W-1:0] COORD_MAX = {1'b0, {(COORD_W - 1) {1'b1}}};
  localparam logic signed [COORD_W-1:0] COORD_MIN = {1'b1, {(COORD_W - 1) {1'b0}}};

  typedef logic [ISSUE_W-1:0] issue_t;

  // Constant schedule of every offset
  logic   [OFFSETS-1:0][1:0]      off_class;
  issue_t [OFFSETS-1:0]           off_slot;
  logic   [OFFSETS-1:0][2:0][1:0] off_delta;

  for (genvar o = 0; o < OFFSETS; o++) begin : g_sched
    assign off_class[o] = offset_class(o);
    assign off_slot[o]  = issue_t'(offset_slot(o));
    for (genvar a = 0; a < 3; a++) begin : g_axis
      assign off_delta[o][a] = offset_delta(o, a);
    end
  end

  // Issue state
  logic                  issuing_r;
  issue_t                cycle_r;
  voxel_key_t            voxel_r;
  logic                  buf_r;
  logic                  wsel_r;
  logic                  rsel_r;
  logic       [BUFS-1:0] filling_r;
  logic       [BUFS-1:0] full_r;
  logic                  last_issue;
  logic                  start;

  assign last_issue  = issuing_r && (cycle_r == issue_t'(ISSUE_CYCLES - 1));
  assign o_grp_ready = (!issuing_r || last_issue) && !filling_r[wsel_r] && !full_r[wsel_r];
  assign start       = i_grp_valid && o_grp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      issuing_r <= 1'b0;
      cycle_r   <= '0;
      wsel_r    <= 1'b0;
    end else begin
      if (start) begin
        issuing_r <= 1'b1;
        cycle_r   <= '0;
        wsel_r    <= !wsel_r;
      end else if (last_issue) begin
        issuing_r <= 1'b0;
      end else if (issuing_r) begin
        cycle_r <= cycle_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      voxel_r <= i_grp_voxel;
      buf_r   <= wsel_r;
    end
  end

  // Neighbor key of each lane this cycle
  logic       [LANES-1:0]                                lane_valid;
  voxel_key_t [LANES-1:0]                                lane_key;
  logic       [LANES-1:0][            2:0][         1:0] lane_delta;
  logic       [LANES-1:0][HASH_TABLES-1:0][BUCKET_W-1:0] lane_bucket;

  always_comb begin
    lane_valid = '0;
    lane_delta = '0;
    for (int o = 0; o < OFFSETS; o++) begin
      if (issuing_r && cycle_r == off_slot[o]) begin
        lane_valid[off_class[o]] = 1'b1;
        lane_delta[off_class[o]] = off_delta[o];
      end
    end
    for (int c = 0; c < LANES; c++) begin
      lane_key[c].x = voxel_r.x + coord_t'(signed'(lane_delta[c][0]));
      lane_key[c].y = voxel_r.y + coord_t'(signed'(lane_delta[c][1]));
      lane_key[c].z = voxel_r.z + coord_t'(signed'(lane_delta[c][2]));

      // Skip a neighbor off the grid
      if ((lane_delta[c][0] == 2'b01 && voxel_r.x == COORD_MAX) ||
          (lane_delta[c][0] == 2'b11 && voxel_r.x == COORD_MIN) ||
          (lane_delta[c][1] == 2'b01 && voxel_r.y == COORD_MAX) ||
          (lane_delta[c][1] == 2'b11 && voxel_r.y == COORD_MIN) ||
          (lane_delta[c][2] == 2'b01 && voxel_r.z == COORD_MAX) ||
          (lane_delta[c][2] == 2'b11 && voxel_r.z == COORD_MIN)) begin
        lane_valid[c] = 1'b0;
      end
      for (int t = 0; t < HASH_TABLES; t++) lane_bucket[c][t] = bucket_of(lane_key[c], t[0]);
    end
  end

  // Read stage: keys and buckets registered, so the memories and the written flags see flops
  logic                                                  rd_active_r;
  logic                                                  rd_last_r;
  issue_t                                                rd_cycle_r;
  logic                                                  rd_buf_r;
  logic       [LANES-1:0]                                rd_valid_r;
  voxel_key_t [LANES-1:0]                                rd_key_r;
  logic       [LANES-1:0][HASH_TABLES-1:0][BUCKET_W-1:0] rd_bucket_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rd_active_r <= 1'b0;
      rd_last_r   <= 1'b0;
    end else begin
      rd_active_r <= issuing_r;
      rd_last_r   <= last_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issuing_r) begin
      rd_cycle_r  <= cycle_r;
      rd_buf_r    <= buf_r;
      rd_valid_r  <= lane_valid;
      rd_key_r    <= lane_key;
      rd_bucket_r <= lane_bucket;
    end
  end

  // Memory reads: the lanes sit in four different banks
  always_comb begin
    o_ram_en   = '0;
    o_ram_addr = '0;
    for (int c = 0; c < LANES; c++) begin
      if (rd_active_r && rd_valid_r[c]) begin
        for (int t = 0; t < HASH_TABLES; t++) begin
          o_ram_en[ram_of(rd_bucket_r[c][t])]   = 1'b1;
          o_ram_addr[ram_of(rd_bucket_r[c][t])] = addr_of(rd_bucket_r[c][t]);
        end
      end
    end
  end

  // Compare stage
  logic                                                  cmp_active_r;
  logic                                                  cmp_last_r;
  issue_t                                                cmp_cycle_r;
  logic                                                  cmp_buf_r;
  logic       [LANES-1:0]                                cmp_valid_r;
  voxel_key_t [LANES-1:0]                                cmp_key_r;
  logic       [LANES-1:0][HASH_TABLES-1:0][BUCKET_W-1:0] cmp_bucket_r;
  logic       [LANES-1:0][HASH_TABLES-1:0]               cmp_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cmp_active_r <= 1'b0;
      cmp_last_r   <= 1'b0;
    end else begin
      cmp_active_r <= rd_active_r;
      cmp_last_r   <= rd_active_r && rd_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_active_r) begin
      cmp_cycle_r  <= rd_cycle_r;
      cmp_buf_r    <= rd_buf_r;
      cmp_valid_r  <= rd_valid_r;
      cmp_key_r    <= rd_key_r;
      cmp_bucket_r <= rd_bucket_r;
      for (int c = 0; c < LANES; c++) begin
        for (int t = 0; t < HASH_TABLES; t++) begin
          cmp_written_r[c][t] <= i_written[rd_bucket_r[c][t]];
        end
      end
    end
  end

  voxel_hit_t [LANES-1:0] lane_res;

  always_comb begin
    for (int c = 0; c < LANES; c++) begin
      bucket_t data;
      lane_res[c] = '0;
      for (int t = 0; t < HASH_TABLES; t++) begin
        data = cmp_written_r[c][t] ? i_ram_rdata[ram_of(cmp_bucket_r[c][t])] : '0;
        for (int w = 0; w < HASH_WAYS; w++) begin
          if (data[w].valid && data[w].key == cmp_key_r[c]) begin
            lane_res[c].hit = 1'b1;
            lane_res[c].base |= data[w].base;
            lane_res[c].count |= data[w].count;
          end
        end
      end
      for (int s = 0; s < HASH_STASH; s++) begin
        if (i_stash[s].valid && i_stash[s].key == cmp_key_r[c]) begin
          lane_res[c].hit = 1'b1;
          lane_res[c].base |= i_stash[s].base;
          lane_res[c].count |= i_stash[s].count;
        end
      end
      if (!cmp_valid_r[c]) lane_res[c] = '0;
    end
  end

  // Result buffers
  voxel_hit_t [BUFS-1:0][OFFSETS-1:0] res_r;

  always_ff @(posedge i_clk) begin
    if (cmp_active_r) begin
      for (int o = 0; o < OFFSETS; o++) begin
        if (cmp_cycle_r == off_slot[o]) res_r[cmp_buf_r][o] <= lane_res[off_class[o]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      filling_r <= '0;
      full_r    <= '0;
      rsel_r    <= 1'b0;
    end else begin
      if (start) filling_r[wsel_r] <= 1'b1;
      if (cmp_active_r && cmp_last_r) begin
        filling_r[cmp_buf_r] <= 1'b0;
        full_r[cmp_buf_r]    <= 1'b1;
      end
      if (i_res_done) begin
        full_r[rsel_r] <= 1'b0;
        rsel_r         <= !rsel_r;
      end
    end
  end

  assign o_res_valid = full_r[rsel_r];
  assign o_res       = res_r[rsel_r];

`ifndef SYNTHESIS
  a_done_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_res_done |-> o_res_valid);

  a_grp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_grp_valid && !o_grp_ready |=> i_grp_valid && $stable(
      i_grp_voxel
  ));

  // At most one hit a lane
  for (genvar c = 0; c < LANES; c++) begin : g_lane_assert
    logic [HASH_TABLES*HASH_WAYS+HASH_STASH-1:0] lane_hits;
    always_comb begin
      for (int t = 0; t < HASH_TABLES; t++) begin
        for (int w = 0; w < HASH_WAYS; w++) begin
          lane_hits[t*HASH_WAYS+w] = cmp_written_r[c][t] && i_ram_rdata[ram_of(cmp_bucket_r[c][t])][
              w].valid && i_ram_rdata[ram_of(cmp_bucket_r[c][t])][w].key == cmp_key_r[c];
        end
      end
      for (int s = 0; s < HASH_STASH; s++) begin
        lane_hits[HASH_TABLES*HASH_WAYS+s] = i_stash[s].valid && i_stash[s].key == cmp_key_r[c];
      end
    end
    a_key_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmp_active_r && cmp_valid_r[c] |-> $onehot0(
        lane_hits
    ));
  end
`endif

endmodule
