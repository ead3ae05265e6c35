[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS ty_pta_pkg.sv ty_kvc_pkg.sv ty_fifo.sv fv_sel_store.sv --top fv_sel_store
prep -top fv_sel_store

[files]
../../rtl/pkg/ty_pta_pkg.sv
../../rtl/kvc/ty_kvc_pkg.sv
../../rtl/common/ty_fifo.sv
fv_sel_store.sv
