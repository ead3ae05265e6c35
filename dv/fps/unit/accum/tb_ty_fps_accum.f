-f rtl/fps/ty_fps_accum.f
dv/fps/unit/accum/tb_fps_accum_store.sv
dv/fps/unit/accum/tb_ty_fps_accum.sv
