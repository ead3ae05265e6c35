rtl/lhr/ty_lhr_pkg.sv
rtl/common/models/fakeregfile_64x64.sv
dv/gate/tb_lhr_gate_reset.sv
