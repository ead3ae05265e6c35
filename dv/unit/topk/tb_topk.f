rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
-f rtl/dist/ty_dist.f
-f rtl/topk/ty_topk.f
dv/unit/topk/tb_topk.sv
