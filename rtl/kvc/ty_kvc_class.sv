// Next-use distance class of each slot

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

    output logic [KVC_SLOTS-1:0][CLASS_W-1:0] o_class
);

  localparam int unsigned UCOORD_W = COORD_W;
  localparam int unsigned CODE_W = 3 * UCOORD_W;
  localparam int unsigned NEAR_W = CLASS_CAP;
  localparam int unsigned STAGES = 4;
  localparam int unsigned LINES = OFFSETS / 3;
  localparam int unsigned OFFSET_SPAN = 1 << OFFSET_W;

  typedef logic [UCOORD_W-1:0] ucoord_t;
  typedef logic [CODE_W-1:0] code_t;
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

  // Bit length of the low bits, for a difference under 2^(CLASS_CAP - 1)
  function automatic logic [CLASS_W-1:0] bit_length(logic [NEAR_W-2:0] value);
    logic [CLASS_W-1:0] length;
    length = '0;
    for (int b = 0; b < NEAR_W - 1; b++) if (value[b]) length = CLASS_W'(b + 1);
    return length;
  endfunction

  // Slot state
  uvoxel_t [  KVC_SLOTS-1:0]              voxel_r;
  logic    [    CLASS_W-1:0]              class_r       [KVC_SLOTS];
  code_t                                  ref_r;

  // Allocations wait one cycle with the page voxel of each lane
  logic    [            1:0]              alloc_valid_r;
  slot_t   [            1:0]              alloc_slot_r;
  uvoxel_t [            1:0]              page_voxel_r;
  uvoxel_t                                alloc_voxel;
  logic    [OFFSET_SPAN-1:0][        2:0] delta_up;
  logic    [OFFSET_SPAN-1:0][        2:0] delta_down;

  // Sweep stages
  slot_t                                  sweep_slot_r;
  logic    [     STAGES-1:0]              stage_valid_r;
  slot_t   [     STAGES-1:0]              stage_slot_r;
  logic    [     STAGES-1:0]              stage_known_r;
  uvoxel_t                                center_r;
  code_t                                  ref_1_r;
  ucoord_t [            2:0][        2:0] axis_r;
  logic    [            2:0][        2:0] axis_in_r;
  code_t                                  ref_2_r;
  logic    [    OFFSETS-1:0][CLASS_W-1:0] length_r;
  logic    [      LINES-1:0][CLASS_W-1:0] line_r;
  logic    [     STAGES-1:0]              stage_kill;
  logic    [    OFFSETS-1:0][CLASS_W-1:0] length_nxt;
  logic    [    CLASS_W-1:0]              nearest;
  uvoxel_t                                ref_voxel;
  logic                                   read_kill;

  // Load the reference with each pair that leaves the decision stage
  assign ref_voxel = unsigned_of(i_ref_voxel);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ref_r <= '0;
    end else if (i_ref_valid) begin
      ref_r <= interleave(ref_voxel[0], ref_voxel[1], ref_voxel[2]);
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

  // Stage 1: read the slot's voxel with the reference
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sweep_slot_r  <= '0;
      stage_valid_r <= '0;
    end else begin
      sweep_slot_r     <= sweep_slot_r + 1'b1;
      stage_valid_r[0] <= !read_kill;
      stage_valid_r[1] <= stage_valid_r[0] && !stage_kill[0];
      stage_valid_r[2] <= stage_valid_r[1] && !stage_kill[1];
      stage_valid_r[3] <= stage_valid_r[2] && !stage_kill[2];
    end
  end

  always_ff @(posedge i_clk) begin
    stage_slot_r[0]  <= sweep_slot_r;
    stage_known_r[0] <= i_tag_valid[sweep_slot_r];
    center_r         <= voxel_r[sweep_slot_r];
    ref_1_r          <= ref_r;
    stage_slot_r[1]  <= stage_slot_r[0];
    stage_known_r[1] <= stage_known_r[0];
    stage_slot_r[2]  <= stage_slot_r[1];
    stage_known_r[2] <= stage_known_r[1];
    stage_slot_r[3]  <= stage_slot_r[2];
    stage_known_r[3] <= stage_known_r[2];
  end

  // Stage 2: one below, the voxel and one above on each axis, flagged inside the grid
  always_ff @(posedge i_clk) begin
    ref_2_r <= ref_1_r;
    for (int a = 0; a < 3; a++) begin
      axis_r[a][0]    <= center_r[a] - 1'b1;
      axis_r[a][1]    <= center_r[a];
      axis_r[a][2]    <= center_r[a] + 1'b1;
      axis_in_r[a][0] <= center_r[a] != '0;
      axis_in_r[a][1] <= 1'b1;
      axis_in_r[a][2] <= center_r[a] != '1;
    end
  end

  // Stage 3: clipped bit length of code xor reference for each neighbor at or after it
  for (genvar o = 0; o < OFFSETS; o++) begin : g_code
    code_t code;
    code_t diff;

    assign code = interleave(axis_r[0][o%3], axis_r[1][(o/3)%3], axis_r[2][o/9]);
    assign diff = code ^ ref_2_r;

    always_comb begin
      if (!(axis_in_r[0][o%3] && axis_in_r[1][(o/3)%3] && axis_in_r[2][o/9]) || code < ref_2_r) begin
        length_nxt[o] = CLASS_W'(CLASS_CAP + 1);
      end else if (|diff[CODE_W-1:NEAR_W-1]) begin
        length_nxt[o] = CLASS_W'(CLASS_CAP);
      end else begin
        length_nxt[o] = bit_length(diff[NEAR_W-2:0]);
      end
    end
  end

  always_ff @(posedge i_clk) length_r <= length_nxt;

  // Stage 4: the nearest of each x line of three neighbors
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LINES; l++) begin
      logic [CLASS_W-1:0] low;
      low = length_r[3*l];
      if (length_r[3*l+1] < low) low = length_r[3*l+1];
      if (length_r[3*l+2] < low) low = length_r[3*l+2];
      line_r[l] <= low;
    end
  end

  // Stage 5: the nearest next use over the lines sets the class
  always_comb begin
    nearest = CLASS_W'(CLASS_CAP + 1);
    for (int l = 0; l < LINES; l++) if (line_r[l] < nearest) nearest = line_r[l];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int s = 0; s < KVC_SLOTS; s++) class_r[s] <= CLASS_W'(CLASS_CAP + 1);
    end else begin
      for (int s = 0; s < KVC_SLOTS; s++) begin
        if ((i_take_valid[0] && i_take_slot[0] == slot_t'(s))
            || (i_take_valid[1] && i_take_slot[1] == slot_t'(s))) begin
          class_r[s] <= '0;
        end else if (stage_valid_r[3] && !stage_kill[3] && stage_slot_r[3] == slot_t'(s)) begin
          class_r[s] <= stage_known_r[3] ? nearest : CLASS_W'(CLASS_CAP + 1);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < KVC_SLOTS; s++) o_class[s] = class_r[s];
  end

endmodule
