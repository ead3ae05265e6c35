[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS ty_lhr_pkg.sv ty_fifo.sv ty_ram_2p.sv ty_lhr_hist_lane.sv fv_lhr_count.sv --top fv_lhr_count
prep -top fv_lhr_count

[files]
../../build/formal/gen/bins8/ty_lhr_pkg.sv
../../rtl/common/ty_fifo.sv
../../rtl/common/ty_ram_2p.sv
../../rtl/lhr/ty_lhr_hist_lane.sv
fv_lhr_count.sv
