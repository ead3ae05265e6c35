-f rtl/lhr/ty_lhr_range.f
dv/lhr/unit/range/tb_lhr_range.sv
