rtl/lhr/ty_lhr_pkg.sv
rtl/lhr/ty_lhr_peak_pkg.sv
rtl/lhr/ty_lhr_sine_pkg.sv
rtl/lhr/ty_lhr_range_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_ram_2p.sv
rtl/common/ty_axil_slave.sv
rtl/lhr/ty_lhr_regs.sv
rtl/lhr/ty_lhr_ingest.sv
rtl/lhr/ty_lhr_hist_lane.sv
rtl/lhr/ty_lhr_hist.sv
rtl/lhr/ty_lhr_peak_thr.sv
rtl/lhr/ty_lhr_peak_filter.sv
rtl/lhr/ty_lhr_peak_keep.sv
rtl/lhr/ty_lhr_peak.sv
rtl/lhr/ty_lhr_range_div.sv
rtl/lhr/ty_lhr_range_tof.sv
rtl/lhr/ty_lhr_range_sine.sv
rtl/lhr/ty_lhr_range_coord.sv
rtl/lhr/ty_lhr_range.sv
rtl/lhr/ty_lhr_wr.sv
rtl/lhr/ty_lhr_top.sv
