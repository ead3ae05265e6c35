rtl/lhr/ty_lhr_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_ram_2p.sv
-f rtl/ty_macro_models.f
rtl/lhr/ty_lhr_ingest.sv
rtl/lhr/ty_lhr_hist_lane.sv
rtl/lhr/ty_lhr_hist.sv
