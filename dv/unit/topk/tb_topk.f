-f rtl/topk/ty_topk.f
-f rtl/dist/ty_dist.f
dv/unit/topk/tb_topk.sv
