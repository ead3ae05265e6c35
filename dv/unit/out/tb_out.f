rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_fifo.sv
-f rtl/out/ty_out.f
dv/unit/out/tb_out.sv
