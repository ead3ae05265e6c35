-f rtl/lhr/ty_lhr_peak.f
dv/lhr/unit/peak/tb_ty_lhr_peak.sv
