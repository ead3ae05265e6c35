rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
-f rtl/ty_macro_models.f
rtl/common/ty_fifo_ram.sv
-f rtl/out/ty_out.f
dv/unit/out/tb_out.sv
