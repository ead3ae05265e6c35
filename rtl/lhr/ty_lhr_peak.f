rtl/lhr/ty_lhr_pkg.sv
rtl/lhr/ty_lhr_peak_pkg.sv
rtl/common/ty_fifo.sv
rtl/lhr/ty_lhr_peak_thr.sv
rtl/lhr/ty_lhr_peak_filter.sv
rtl/lhr/ty_lhr_peak_keep.sv
rtl/lhr/ty_lhr_peak.sv
