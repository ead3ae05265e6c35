-f rtl/ty_macro_models.f
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
rtl/common/ty_ram_2p.sv
dv/unit/ram/tb_ty_ram_hold.sv
