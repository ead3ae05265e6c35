// Compare-exchange element

module ty_topk_ce
  import ty_pta_pkg::*;
(
    input  sort_ent_t i_a,
    input  sort_ent_t i_b,
    output sort_ent_t o_lo,
    output sort_ent_t o_hi
);

  localparam int unsigned PARTS = 3;
  localparam int unsigned PART_W = (SORT_KEY_W + PARTS - 1) / PARTS;
  localparam int unsigned PADDED_W = PARTS * PART_W;

  logic [PADDED_W-1:0] key_a;
  logic [PADDED_W-1:0] key_b;
  logic [   PARTS-1:0] less;
  logic [   PARTS-1:1] equal;
  logic                swap;

  assign key_a = PADDED_W'(i_a.key);
  assign key_b = PADDED_W'(i_b.key);

  // Compare the key in three parts side by side. Synthesis otherwise builds the cheapest 51-bit
  // compare, one long carry chain, which misses the clock after the operand muxes of the merge.
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    assign less[part] = key_b[part*PART_W+:PART_W] < key_a[part*PART_W+:PART_W];
    if (part > 0) begin : g_equal
      assign equal[part] = key_b[part*PART_W+:PART_W] == key_a[part*PART_W+:PART_W];
    end
  end

  assign swap = less[2] || (equal[2] && (less[1] || (equal[1] && less[0])));
  assign o_lo = swap ? i_b : i_a;
  assign o_hi = swap ? i_a : i_b;

endmodule
