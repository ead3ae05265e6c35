rtl/fps/ty_fps_pkg.sv
-f rtl/ty_macro_models.f
