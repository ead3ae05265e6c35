rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
-f rtl/ty_macro_models.f
rtl/common/ty_stream_rd.sv
rtl/build/ty_build_coalesce.sv
rtl/build/ty_build.sv
