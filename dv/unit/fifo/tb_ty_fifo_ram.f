rtl/common/ty_fifo.sv
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
-f rtl/ty_macro_models.f
rtl/common/ty_fifo_ram.sv
dv/unit/fifo/tb_ty_fifo_ram.sv
