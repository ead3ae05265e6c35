rtl/fps/ty_fps_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
-f rtl/ty_macro_models.f
rtl/fps/ty_fps_vox_table.sv
rtl/fps/ty_fps_vox.sv
dv/formal/fv_fps_table_props.sv
dv/fps/unit/vox/tb_ty_fps_vox.sv
