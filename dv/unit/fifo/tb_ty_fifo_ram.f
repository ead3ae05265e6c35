rtl/common/ty_fifo.sv
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
rtl/common/ty_fifo_ram.sv
dv/unit/fifo/tb_ty_fifo_ram.sv
