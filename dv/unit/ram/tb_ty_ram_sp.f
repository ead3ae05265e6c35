+define+SYNTHESIS
rtl/common/models/fakeram7_64x256.sv
rtl/common/models/fakeram7_128x64.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeram7_256x32.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
dv/unit/ram/tb_ty_ram_sp.sv
