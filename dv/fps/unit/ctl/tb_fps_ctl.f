-f rtl/ty_fps.f
dv/fps/unit/ctl/tb_fps_ctl.sv
