[tasks]
prove
beats
progress

[options]
prove: mode prove
prove: depth 3
beats: mode prove
beats: depth 3
progress: mode prove

[engines]
prove: smtbmc yices
beats: smtbmc yices
progress: abc pdr

[script]
prove: read_slang -D FORMAL -D SYNTHESIS ty_lhr_pkg.sv ty_fifo.sv ty_skid.sv ty_lhr_wr.sv fv_lhr_wr.sv --top fv_lhr_wr
beats: read_slang -D FORMAL -D SYNTHESIS -D W_BEATS ty_lhr_pkg.sv ty_fifo.sv ty_skid.sv ty_lhr_wr.sv fv_lhr_wr.sv --top fv_lhr_wr
progress: read_slang -D FORMAL -D SYNTHESIS -D PROGRESS ty_lhr_pkg.sv ty_fifo.sv ty_skid.sv ty_lhr_wr.sv fv_lhr_wr.sv --top fv_lhr_wr
prep -top fv_lhr_wr

[files]
../../rtl/lhr/ty_lhr_pkg.sv
../../rtl/common/ty_fifo.sv
../../rtl/common/ty_skid.sv
../../rtl/lhr/ty_lhr_wr.sv
fv_lhr_wr.sv
