rtl/lhr/ty_lhr_pkg.sv
rtl/lhr/ty_lhr_sine_pkg.sv
rtl/lhr/ty_lhr_range_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/lhr/ty_lhr_range_sine.sv
rtl/lhr/ty_lhr_range_div.sv
rtl/lhr/ty_lhr_range_tof.sv
rtl/lhr/ty_lhr_range_coord.sv
rtl/lhr/ty_lhr_range.sv
