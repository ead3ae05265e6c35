[tasks]
account
order
count

[options]
account: mode bmc
account: depth 12
order: mode bmc
order: depth 11
count: mode prove
count: depth 3

[engines]
account: abc bmc3
order: abc bmc3
count: smtbmc yices

[script]
account: read_slang -D FORMAL -D SYNTHESIS -D ACCOUNT_ONLY ty_pta_pkg.sv ty_fifo.sv ty_rr_arb.sv ty_axi_wr.sv fv_axi_wr.sv --top fv_axi_wr
order: read_slang -D FORMAL -D SYNTHESIS -D ORDER_ONLY ty_pta_pkg.sv ty_fifo.sv ty_rr_arb.sv ty_axi_wr.sv fv_axi_wr.sv --top fv_axi_wr
count: read_slang -D FORMAL -D SYNTHESIS -D ACCOUNT_ONLY -D COUNT_ONLY ty_pta_pkg.sv ty_fifo.sv ty_rr_arb.sv ty_axi_wr.sv fv_axi_wr.sv --top fv_axi_wr
prep -top fv_axi_wr

[files]
account: ../../rtl/pkg/ty_pta_pkg.sv
order: ../../rtl/pkg/ty_pta_pkg.sv
count: ../../build/formal/gen/data16/ty_pta_pkg.sv
../../rtl/common/ty_fifo.sv
../../rtl/common/ty_rr_arb.sv
../../rtl/axi/ty_axi_wr.sv
fv_axi_wr.sv
