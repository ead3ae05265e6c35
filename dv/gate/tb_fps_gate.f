+define+GATE_NETLIST
-f dv/gate/tb_fps_gate_models.f
dv/common/tb_rand_pkg.sv
dv/common/tb_text_pkg.sv
dv/fps/tb/tb_fps_pkg.sv
dv/fps/tb/tb_fps_mem.sv
dv/common/tb_axil_host.sv
dv/fps/tb/tb_fps_host.sv
dv/fps/tb/tb_fps_check.sv
dv/fps/tb/tb_fps_top.sv
