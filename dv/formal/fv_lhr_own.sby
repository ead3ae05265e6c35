[tasks]
prove
progress

[options]
prove: mode prove
progress: mode bmc
progress: depth 112

[engines]
prove: abc pdr
progress: abc bmc3

[script]
prove: read_slang -D FORMAL -D SYNTHESIS ty_lhr_pkg.sv ty_fifo.sv ty_ram_2p.sv ty_lhr_ingest.sv ty_lhr_hist_lane.sv ty_lhr_hist.sv fv_lhr_own.sv --top fv_lhr_own
progress: read_slang -D FORMAL -D SYNTHESIS -D PROGRESS ty_lhr_pkg.sv ty_fifo.sv ty_ram_2p.sv ty_lhr_ingest.sv ty_lhr_hist_lane.sv ty_lhr_hist.sv fv_lhr_own.sv --top fv_lhr_own
prep -top fv_lhr_own

[files]
../../build/formal/gen/lanes2/ty_lhr_pkg.sv
../../rtl/common/ty_fifo.sv
../../rtl/common/ty_ram_2p.sv
../../rtl/lhr/ty_lhr_ingest.sv
../../rtl/lhr/ty_lhr_hist_lane.sv
../../rtl/lhr/ty_lhr_hist.sv
fv_lhr_own.sv
