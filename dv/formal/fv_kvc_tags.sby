[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS ty_pta_pkg.sv ty_kvc_pkg.sv ty_fifo.sv ty_kvc_lru.sv ty_kvc_tags.sv fv_lru_shape.sv fv_kvc_tags.sv --top fv_kvc_tags
prep -top fv_kvc_tags

[files]
../../build/formal/gen/slots4/ty_pta_pkg.sv
../../rtl/kvc/ty_kvc_pkg.sv
../../rtl/common/ty_fifo.sv
../../rtl/kvc/ty_kvc_lru.sv
../../rtl/kvc/ty_kvc_tags.sv
fv_lru_shape.sv
fv_kvc_tags.sv
