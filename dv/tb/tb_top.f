-f rtl/ty_pta.f
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_axil_host.sv
dv/tb/tb_axi_check.sv
dv/tb/tb_reset_watch.sv
dv/tb/tb_cover.sv
dv/tb/tb_top.sv
