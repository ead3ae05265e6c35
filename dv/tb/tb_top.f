-f rtl/ty_pta.f
-f rtl/ty_macro_models.f
dv/common/tb_rand_pkg.sv
dv/common/tb_text_pkg.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/common/tb_axil_host.sv
dv/common/tb_axil_props.sv
dv/tb/tb_host.sv
dv/tb/tb_axi_check.sv
dv/tb/tb_reset_watch.sv
dv/tb/tb_cover.sv
dv/tb/tb_top.sv
