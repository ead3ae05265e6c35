rtl/fps/ty_fps_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
-f rtl/ty_macro_models.f
rtl/fps/ty_fps_store.sv
rtl/fps/ty_fps_lanes_lane.sv
rtl/fps/ty_fps_lanes_argmax.sv
rtl/fps/ty_fps_lanes.sv
dv/common/tb_rand_pkg.sv
dv/fps/unit/lanes/tb_ty_fps_lanes.sv
