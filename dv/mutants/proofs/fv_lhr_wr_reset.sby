[options]
mode bmc
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS ty_lhr_pkg.sv ty_fifo.sv ty_skid.sv ty_lhr_wr.sv fv_lhr_wr_reset.sv --top fv_lhr_wr_reset
prep -top fv_lhr_wr_reset

[files]
../../../rtl/lhr/ty_lhr_pkg.sv
../../../rtl/common/ty_fifo.sv
../../../rtl/common/ty_skid.sv
../../../rtl/lhr/ty_lhr_wr.sv
fv_lhr_wr_reset.sv
