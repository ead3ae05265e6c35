[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS ty_pta_pkg.sv ty_fifo.sv ty_hash_rows_pkg.sv ty_hash_pkg.sv ty_hash_insert.sv fv_hash_wbuf.sv --top fv_hash_wbuf
prep -top fv_hash_wbuf

[files]
../../../rtl/pkg/ty_pta_pkg.sv
../../../rtl/common/ty_fifo.sv
../../../rtl/hash/ty_hash_rows_pkg.sv
../../../rtl/hash/ty_hash_pkg.sv
../../../rtl/hash/ty_hash_insert.sv
fv_hash_wbuf.sv
