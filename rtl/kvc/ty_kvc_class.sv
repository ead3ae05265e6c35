// Next-use key of each slot

module ty_kvc_class
  import ty_pta_pkg::*;
  import ty_kvc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic                                     i_ref_valid,
    input voxel_key_t                               i_ref_voxel,
    input logic       [          1:0]               i_take_valid,
    input logic       [          1:0][  SLOT_W-1:0] i_take_slot,
    input logic       [          1:0]               i_alloc_valid,
    input logic       [          1:0][  SLOT_W-1:0] i_alloc_slot,
    input logic       [          1:0][OFFSET_W-1:0] i_alloc_off,
    input voxel_key_t                               i_alloc_voxel,
    input logic       [KVC_SLOTS-1:0]               i_tag_valid,

    output logic [KVC_SLOTS-1:0][KEY_W-1:0] o_key
);

  localparam int unsigned UCOORD_W = COORD_W;
  localparam int unsigned CODE_W = 3 * UCOORD_W;
  localparam int unsigned UPPER_W = CODE_W - NEAR_W;
  localparam int unsigned STAGES = 5;
  localparam int unsigned LINES = OFFSETS / 3;
  localparam int unsigned OFFSET_SPAN = 1 << OFFSET_W;

  typedef logic [UCOORD_W-1:0] ucoord_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [UPPER_W-1:0] upper_t;
  typedef logic [NEAR_W-1:0] near_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef ucoord_t [2:0] uvoxel_t;

  // Neighbor offsets in the expansion's order: 0 is the center, then dz outermost, dx innermost
  function automatic logic signed [1:0] delta_of(int unsigned offset, int unsigned axis);
    int unsigned index;
    if (offset == 0) return 2'sd0;
    index = (offset <= 13) ? offset - 1 : offset;
    case (axis)
      0: return 2'(int'(index % 3) - 1);
      1: return 2'(int'((index / 3) % 3) - 1);
      default: return 2'(int'(index / 9) - 1);
    endcase
  endfunction

  function automatic uvoxel_t unsigned_of(voxel_key_t voxel);
    return {
      {~voxel.z[COORD_W-1], voxel.z[COORD_W-2:0]},
      {~voxel.y[COORD_W-1], voxel.y[COORD_W-2:0]},
      {~voxel.x[COORD_W-1], voxel.x[COORD_W-2:0]}
    };
  endfunction

  function automatic code_t interleave(ucoord_t x, ucoord_t y, ucoord_t z);
    code_t code;
    for (int b = 0; b < UCOORD_W; b++) begin
      code[3*b]   = x[b];
      code[3*b+1] = y[b];
      code[3*b+2] = z[b];
    end
    return code;
  endfunction

  // Bit length of a near distance and the bits below its leading one, padded with zeros
  function automatic key_t key_of(near_t distance);
    logic [NEAR_W+KEY_FRACTION_W-1:0] shifted;
    key_t key;
    shifted = {distance, KEY_FRACTION_W'(0)};
    key = '0;
    for (int b = 0; b < NEAR_W; b++) begin
      if (distance[b]) begin
        key = {4'(b + 1), KEY_FRACTION_W'(shifted >> b)};
      end
    end
    return key;
  endfunction

  // Slot state
  uvoxel_t [  KVC_SLOTS-1:0]      voxel_r;
  key_t                           key_r         [KVC_SLOTS];
  code_t                          ref_r;
  upper_t                         upper_r;

  // Allocations wait one cycle with the page voxel of each lane
  logic    [            1:0]      alloc_valid_r;
  slot_t   [            1:0]      alloc_slot_r;
  uvoxel_t [            1:0]      page_voxel_r;
  uvoxel_t                        alloc_voxel;
  logic    [OFFSET_SPAN-1:0][2:0] delta_up;
  logic    [OFFSET_SPAN-1:0][2:0] delta_down;

  // Sweep stages
  slot_t                          sweep_slot_r;
  logic    [     STAGES-1:0]      stage_valid_r;
  slot_t   [     STAGES-1:0]      stage_slot_r;
  logic    [     STAGES-1:0]      stage_known_r;
  uvoxel_t                        center_r;
  code_t                          ref_1_r;
  upper_t                         upper_1_r;
  ucoord_t [            2:0][2:0] axis_r;
  logic    [            2:0][2:0] axis_in_r;
  code_t                          ref_2_r;
  upper_t                         upper_2_r;
  logic    [    OFFSETS-1:0]      usable_r;
  logic    [    OFFSETS-1:0]      near_r;
  near_t   [    OFFSETS-1:0]      distance_r;
  logic    [    OFFSETS-1:0]      usable_3_r;
  key_t    [    OFFSETS-1:0]      code_key_r;
  key_t    [      LINES-1:0]      line_r;
  key_t    [      LINES-1:0]      line_nxt;
  logic    [     STAGES-1:0]      stage_kill;
  logic    [    OFFSETS-1:0]      usable_nxt;
  logic    [    OFFSETS-1:0]      near_nxt;
  near_t   [    OFFSETS-1:0]      distance_nxt;
  key_t                           nearest;
  uvoxel_t                        ref_voxel;
  code_t                          ref_code;
  logic                           read_kill;

  // Load the reference and its upper part plus one with each pair that leaves the decision stage
  assign ref_voxel = unsigned_of(i_ref_voxel);
  assign ref_code  = interleave(ref_voxel[0], ref_voxel[1], ref_voxel[2]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ref_r   <= '0;
      upper_r <= upper_t'(1);
    end else if (i_ref_valid) begin
      ref_r   <= ref_code;
      upper_r <= ref_code[CODE_W-1:NEAR_W] + 1'b1;
    end
  end

  // Offsets past the last one never arrive, and their entries are zero
  for (genvar o = 0; o < OFFSET_SPAN; o++) begin : g_delta
    for (genvar a = 0; a < 3; a++) begin : g_axis
      assign delta_up[o][a]   = o < OFFSETS && delta_of(o, a) == 2'sd1;
      assign delta_down[o][a] = o < OFFSETS && delta_of(o, a) == -2'sd1;
    end
  end

  // Add the offset of each lane's entry before the allocation is known. The voxel and the offsets
  // come from the decision stage's registers and only the valids are late, so the adders stay off
  // the write into the 128 slots.
  assign alloc_voxel = unsigned_of(i_alloc_voxel);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      alloc_valid_r <= '0;
    end else begin
      alloc_valid_r <= i_alloc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_slot_r <= i_alloc_slot;
    for (int i = 0; i < 2; i++) begin
      for (int a = 0; a < 3; a++) begin
        page_voxel_r[i][a] <= alloc_voxel[a]
                            + ucoord_t'(delta_up[i_alloc_off[i]][a])
                            - ucoord_t'(delta_down[i_alloc_off[i]][a]);
      end
    end
  end

  // Write the page voxels
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      if (alloc_valid_r[i]) voxel_r[alloc_slot_r[i]] <= page_voxel_r[i];
    end
  end

  // Drop a sweep result whose slot is taken, or written, in any cycle from its read onwards
  always_comb begin
    read_kill = 1'b0;
    for (int i = 0; i < 2; i++) begin
      read_kill = read_kill || (i_take_valid[i] && i_take_slot[i] == sweep_slot_r)
               || (alloc_valid_r[i] && alloc_slot_r[i] == sweep_slot_r);
    end
    for (int s = 0; s < STAGES; s++) begin
      stage_kill[s] = (i_take_valid[0] && i_take_slot[0] == stage_slot_r[s])
                   || (i_take_valid[1] && i_take_slot[1] == stage_slot_r[s]);
    end
  end

  // Stage 1: read the slot's voxel and tag valid with the reference
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sweep_slot_r  <= '0;
      stage_valid_r <= '0;
    end else begin
      sweep_slot_r     <= sweep_slot_r + 1'b1;
      stage_valid_r[0] <= !read_kill;
      for (int s = 1; s < STAGES; s++) begin
        stage_valid_r[s] <= stage_valid_r[s-1] && !stage_kill[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stage_slot_r[0]  <= sweep_slot_r;
    stage_known_r[0] <= i_tag_valid[sweep_slot_r];
    center_r         <= voxel_r[sweep_slot_r];
    ref_1_r          <= ref_r;
    upper_1_r        <= upper_r;
    for (int s = 1; s < STAGES; s++) stage_slot_r[s] <= stage_slot_r[s-1];
    for (int s = 1; s < STAGES; s++) stage_known_r[s] <= stage_known_r[s-1];
  end

  // Stage 2: one below, the voxel and one above on each axis, flagged inside the grid
  always_ff @(posedge i_clk) begin
    ref_2_r   <= ref_1_r;
    upper_2_r <= upper_1_r;
    for (int a = 0; a < 3; a++) begin
      axis_r[a][0]    <= center_r[a] - 1'b1;
      axis_r[a][1]    <= center_r[a];
      axis_r[a][2]    <= center_r[a] + 1'b1;
      axis_in_r[a][0] <= center_r[a] != '0;
      axis_in_r[a][1] <= 1'b1;
      axis_in_r[a][2] <= center_r[a] != '1;
    end
  end

  // Stage 3: whether each neighbor is at or after the reference, and its low distance. The high
  // parts need only equality: without a borrow from the low part they match the reference,
  // with one they match the upper reference.
  for (genvar o = 0; o < OFFSETS; o++) begin : g_code
    code_t code;
    logic  in_grid;
    logic  above;
    logic  borrow;

    assign code = interleave(axis_r[0][o%3], axis_r[1][(o/3)%3], axis_r[2][o/9]);
    assign in_grid = axis_in_r[0][o%3] && axis_in_r[1][(o/3)%3] && axis_in_r[2][o/9];
    assign above = code >= ref_2_r;
    assign borrow = code[NEAR_W-1:0] < ref_2_r[NEAR_W-1:0];

    assign usable_nxt[o] = in_grid && above;
    assign distance_nxt[o] = code[NEAR_W-1:0] - ref_2_r[NEAR_W-1:0];
    assign near_nxt[o] = borrow ? code[CODE_W-1:NEAR_W] == upper_2_r
                                : code[CODE_W-1:NEAR_W] == ref_2_r[CODE_W-1:NEAR_W];
  end

  always_ff @(posedge i_clk) begin
    usable_r   <= usable_nxt;
    near_r     <= near_nxt;
    distance_r <= distance_nxt;
  end

  // Stage 4: the key of each neighbor, the unusable and far ones first
  always_ff @(posedge i_clk) begin
    usable_3_r <= usable_r & {OFFSETS{stage_known_r[2]}};
    for (int o = 0; o < OFFSETS; o++) begin
      if (!stage_known_r[2] || !usable_r[o]) begin
        code_key_r[o] <= key_t'(KEY_NONE);
      end else if (!near_r[o]) begin
        code_key_r[o] <= key_t'(KEY_FAR);
      end else begin
        code_key_r[o] <= key_of(distance_r[o]);
      end
    end
  end

  // Stage 5: codes rise along x, so the first usable neighbor of a line has its smallest key
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      if (usable_3_r[3*l]) line_nxt[l] = code_key_r[3*l];
      else if (usable_3_r[3*l+1]) line_nxt[l] = code_key_r[3*l+1];
      else line_nxt[l] = code_key_r[3*l+2];
    end
  end

  always_ff @(posedge i_clk) line_r <= line_nxt;

  // Stage 6: the smallest line key, from all-pairs compares and a one-hot select
  always_comb begin
    logic [LINES-1:0] wins;
    for (int l = 0; l < LINES; l++) begin
      wins[l] = 1'b1;
      for (int m = 0; m < LINES; m++) begin
        if (m < l) wins[l] = wins[l] && line_r[l] < line_r[m];
        if (m > l) wins[l] = wins[l] && line_r[l] <= line_r[m];
      end
    end
    nearest = '0;
    for (int l = 0; l < LINES; l++) nearest = nearest | ({KEY_W{wins[l]}} & line_r[l]);
  end

  // Force the top key for a slot without a tag again at the write. Its voxel was never written,
  // and in a netlist started from unknown values the selects above would carry those unknowns.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int s = 0; s < KVC_SLOTS; s++) key_r[s] <= key_t'(KEY_NONE);
    end else begin
      for (int s = 0; s < KVC_SLOTS; s++) begin
        if ((i_take_valid[0] && i_take_slot[0] == slot_t'(s))
            || (i_take_valid[1] && i_take_slot[1] == slot_t'(s))) begin
          key_r[s] <= '0;
        end else if (stage_valid_r[STAGES-1] && !stage_kill[STAGES-1]
                     && stage_slot_r[STAGES-1] == slot_t'(s)) begin
          key_r[s] <= stage_known_r[STAGES-1] ? nearest : key_t'(KEY_NONE);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < KVC_SLOTS; s++) o_key[s] = key_r[s];
  end

`ifndef SYNTHESIS
  // Smallest keys by plain compares, to check the selects that replace them
  key_t [LINES-1:0] line_low;
  key_t             lowest;

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      line_low[l] = code_key_r[3*l];
      if (code_key_r[3*l+1] < line_low[l]) line_low[l] = code_key_r[3*l+1];
      if (code_key_r[3*l+2] < line_low[l]) line_low[l] = code_key_r[3*l+2];
    end
    lowest = line_r[0];
    for (int l = 1; l < LINES; l++) if (line_r[l] < lowest) lowest = line_r[l];
  end

  a_upper_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    upper_r == upper_t'(ref_r[CODE_W-1:NEAR_W] + 1'b1));
  a_line_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    stage_valid_r[3] |-> line_nxt == line_low);
  a_nearest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    stage_valid_r[4] |-> nearest == lowest);
`endif

endmodule
