[tasks]
order
progress

[options]
order: mode bmc
order: depth 28
progress: mode bmc
progress: depth 60

[engines]
order: smtbmc yices
progress: abc bmc3

[script]
order: read_slang -D FORMAL -D SYNTHESIS ty_lhr_pkg.sv ty_lhr_sine_pkg.sv ty_lhr_range_pkg.sv ty_fifo.sv ty_skid.sv ty_lhr_range_sine.sv ty_lhr_range_div.sv ty_lhr_range_tof.sv ty_lhr_range_coord.sv ty_lhr_range.sv fv_lhr_range.sv --top fv_lhr_range
progress: read_slang -D FORMAL -D SYNTHESIS -D PROGRESS ty_lhr_pkg.sv ty_lhr_sine_pkg.sv ty_lhr_range_pkg.sv ty_fifo.sv ty_skid.sv ty_lhr_range_sine.sv ty_lhr_range_div.sv ty_lhr_range_tof.sv ty_lhr_range_coord.sv ty_lhr_range.sv fv_lhr_range.sv --top fv_lhr_range
prep -top fv_lhr_range
flatten
memory_map
opt -fast
splitcells
opt_clean
splitcells
opt_clean
splitcells
opt_clean

[files]
../../rtl/lhr/ty_lhr_pkg.sv
../../rtl/lhr/ty_lhr_sine_pkg.sv
../../rtl/lhr/ty_lhr_range_pkg.sv
../../rtl/common/ty_fifo.sv
../../rtl/common/ty_skid.sv
../../rtl/lhr/ty_lhr_range_sine.sv
../../rtl/lhr/ty_lhr_range_div.sv
../../rtl/lhr/ty_lhr_range_tof.sv
../../rtl/lhr/ty_lhr_range_coord.sv
../../rtl/lhr/ty_lhr_range.sv
fv_lhr_range.sv
