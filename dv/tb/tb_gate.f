+define+GATE_NETLIST
rtl/pkg/ty_pta_pkg.sv
rtl/common/models/fakeram7_64x256.sv
rtl/common/models/fakeram7_128x64.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeram7_256x32.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/models/fakeregfile_32x46.sv
rtl/common/models/fakeregfile_64x64.sv
rtl/common/models/fakeregfile_128x64.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_axil_host.sv
dv/tb/tb_axi_check.sv
dv/tb/tb_reset_watch.sv
dv/tb/tb_top.sv
