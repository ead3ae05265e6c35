-f dv/gate/tb_gate_models.f
dv/gate/tb_gate_reset.sv
