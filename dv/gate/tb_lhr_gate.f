+define+GATE_NETLIST
rtl/lhr/ty_lhr_pkg.sv
-f rtl/ty_macro_models.f
dv/common/tb_rand_pkg.sv
dv/common/tb_text_pkg.sv
dv/lhr/tb/tb_lhr_pkg.sv
dv/lhr/tb/tb_lhr_mem.sv
dv/lhr/tb/tb_lhr_sensor.sv
dv/common/tb_axil_host.sv
dv/lhr/tb/tb_lhr_host.sv
dv/lhr/tb/tb_lhr_check.sv
dv/lhr/tb/tb_lhr_top.sv
