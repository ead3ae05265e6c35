rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
-f rtl/ty_macro_models.f
-f rtl/hash/ty_hash.f
dv/unit/hash/ty_hash_ref_pkg.sv
dv/unit/hash/tb_ty_hash.sv
