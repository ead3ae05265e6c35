-f rtl/lhr/ty_lhr_hist.f
dv/lhr/unit/hist/tb_ty_lhr_ingest.sv
