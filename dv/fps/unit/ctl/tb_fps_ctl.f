-f rtl/ty_fps.f
-f rtl/ty_macro_models.f
dv/fps/unit/ctl/tb_fps_ctl.sv
