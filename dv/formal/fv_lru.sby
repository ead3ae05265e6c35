[tasks]
prove4
bmc8

[options]
prove4: mode prove
prove4: depth 6
bmc8: mode bmc
bmc8: depth 10

[engines]
prove4: smtbmc yices
bmc8: abc bmc3

[script]
prove4: read_slang -D FORMAL -D SYNTHESIS ty_pta_pkg.sv ty_kvc_pkg.sv ty_fifo.sv ty_kvc_lru.sv fv_lru_shape.sv fv_lru.sv --top fv_lru
bmc8: read_slang -D FORMAL -D SYNTHESIS -D BOUNDED ty_pta_pkg.sv ty_kvc_pkg.sv ty_fifo.sv ty_kvc_lru.sv fv_lru_shape.sv fv_lru.sv --top fv_lru
prep -top fv_lru

[files]
prove4: ../../build/formal/gen/slots4/ty_pta_pkg.sv
bmc8: ../../build/formal/gen/slots8/ty_pta_pkg.sv
../../rtl/kvc/ty_kvc_pkg.sv
../../rtl/common/ty_fifo.sv
../../rtl/kvc/ty_kvc_lru.sv
fv_lru_shape.sv
fv_lru.sv
