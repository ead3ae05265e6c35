rtl/common/ty_fifo.sv
rtl/common/ty_ram_2p.sv
rtl/common/ty_fifo_2p.sv
dv/unit/fifo/tb_ty_fifo_2p.sv
