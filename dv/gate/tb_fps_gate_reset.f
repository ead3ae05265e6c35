-f dv/gate/tb_fps_gate_models.f
dv/gate/tb_fps_gate_reset.sv
