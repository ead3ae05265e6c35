rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
-f rtl/ty_macro_models.f
rtl/kvc/ty_kvc_pkg.sv
rtl/kvc/ty_kvc_lru.sv
rtl/kvc/ty_kvc_tags.sv
rtl/kvc/ty_kvc_class.sv
rtl/kvc/ty_kvc_fill.sv
rtl/kvc/ty_kvc_banks.sv
rtl/kvc/ty_kvc_list.sv
rtl/kvc/ty_kvc_group.sv
rtl/kvc/ty_kvc_cand.sv
rtl/kvc/ty_kvc_gather.sv
rtl/kvc/ty_kvc.sv
