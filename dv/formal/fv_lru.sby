[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS ty_pta_pkg.sv ty_kvc_pkg.sv ty_fifo.sv ty_kvc_lru.sv fv_lru.sv --top fv_lru
prep -top fv_lru

[files]
../../build/formal/gen/ty_pta_pkg.sv
../../rtl/kvc/ty_kvc_pkg.sv
../../rtl/common/ty_fifo.sv
../../rtl/kvc/ty_kvc_lru.sv
fv_lru.sv
