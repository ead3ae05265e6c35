+define+GATE_NETLIST
-f dv/gate/tb_gate_models.f
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_axil_host.sv
dv/tb/tb_axi_check.sv
dv/tb/tb_reset_watch.sv
dv/tb/tb_top.sv
