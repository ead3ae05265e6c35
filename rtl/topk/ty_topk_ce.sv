// Compare-exchange element

module ty_topk_ce
  import ty_pta_pkg::*;
(
    input  sort_ent_t i_a,
    input  sort_ent_t i_b,
    output sort_ent_t o_lo,
    output sort_ent_t o_hi
);

  logic swap;

  assign swap = i_b.key < i_a.key;
  assign o_lo = swap ? i_b : i_a;
  assign o_hi = swap ? i_a : i_b;

endmodule
