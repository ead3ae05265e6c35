rtl/common/ty_fifo.sv
rtl/common/ty_ram_2p.sv
-f rtl/ty_macro_models.f
rtl/common/ty_fifo_2p.sv
dv/unit/fifo/tb_ty_fifo_2p.sv
