-f rtl/fps/ty_fps_accum.f
rtl/fps/ty_fps_store.sv
dv/fps/unit/accum/tb_ty_fps_accum.sv
