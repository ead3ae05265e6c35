-f rtl/kvc/ty_kvc.f
dv/unit/kvc/tb_kvc.sv
