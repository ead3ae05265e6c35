rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/topk/ty_topk_pkg.sv
rtl/topk/ty_topk_ce.sv
rtl/topk/ty_topk_sort16.sv
rtl/topk/ty_topk_merge.sv
rtl/topk/ty_topk_sched.sv
rtl/topk/ty_topk.sv
