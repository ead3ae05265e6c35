+define+TY_RAM_FLOPS
rtl/lhr/ty_lhr_pkg.sv
rtl/lhr/ty_lhr_sine_pkg.sv
rtl/lhr/ty_lhr_range_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_ram_2p.sv
rtl/lhr/ty_lhr_ingest.sv
rtl/lhr/ty_lhr_hist_lane.sv
rtl/lhr/ty_lhr_hist.sv
rtl/lhr/ty_lhr_range_sine.sv
rtl/lhr/ty_lhr_range_div.sv
rtl/lhr/ty_lhr_range_tof.sv
rtl/lhr/ty_lhr_range_coord.sv
rtl/lhr/ty_lhr_range.sv
rtl/lhr/ty_lhr_wr.sv
dv/formal/fv_lhr_wr.sv
dv/formal/fv_lhr_own.sv
dv/formal/fv_lhr_count.sv
dv/formal/fv_lhr_range.sv
dv/formal/fv_lhr_wr_tb.sv
dv/formal/fv_lhr_own_tb.sv
dv/formal/fv_lhr_count_tb.sv
dv/formal/fv_lhr_range_tb.sv
