-f rtl/ty_fps.f
-f rtl/ty_macro_models.f
dv/common/tb_rand_pkg.sv
dv/common/tb_text_pkg.sv
dv/fps/tb/tb_fps_pkg.sv
dv/fps/tb/tb_fps_mem.sv
dv/common/tb_axil_host.sv
dv/common/tb_axil_props.sv
dv/fps/tb/tb_fps_host.sv
dv/fps/tb/tb_fps_check.sv
dv/fps/tb/tb_fps_top.sv
dv/fps/tb/tb_fps_cover.sv
dv/formal/fv_fps_rd_props.sv
dv/formal/fv_fps_wr_props.sv
dv/formal/fv_fps_table_props.sv
dv/fps/tb/tb_fps_props.sv
