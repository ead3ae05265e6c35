rtl/lhr/ty_lhr_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_axil_slave.sv
rtl/lhr/ty_lhr_regs.sv
rtl/lhr/ty_lhr_wr.sv
dv/lhr/unit/wr/tb_lhr_wr.sv
