-f rtl/ty_lhr.f
dv/lhr/tb/tb_lhr_pkg.sv
dv/lhr/tb/tb_lhr_mem.sv
dv/lhr/tb/tb_lhr_sensor.sv
dv/lhr/tb/tb_lhr_host.sv
dv/lhr/tb/tb_lhr_check.sv
dv/lhr/tb/tb_lhr_top.sv
dv/lhr/tb/tb_lhr_props.sv
