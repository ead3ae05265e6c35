[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS ty_pta_pkg.sv ty_skid.sv ty_rr_arb.sv ty_axi_rd.sv fv_axi_rd.sv --top fv_axi_rd
prep -top fv_axi_rd

[files]
../../rtl/pkg/ty_pta_pkg.sv
../../rtl/common/ty_skid.sv
../../rtl/common/ty_rr_arb.sv
../../rtl/axi/ty_axi_rd.sv
fv_axi_rd.sv
