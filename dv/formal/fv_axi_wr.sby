[tasks]
account
order

[options]
mode bmc
account: depth 12
order: depth 11

[engines]
abc bmc3

[script]
account: read_slang -D FORMAL -D SYNTHESIS -D ACCOUNT_ONLY ty_pta_pkg.sv ty_fifo.sv ty_axi_wr.sv fv_axi_wr.sv --top fv_axi_wr
order: read_slang -D FORMAL -D SYNTHESIS -D ORDER_ONLY ty_pta_pkg.sv ty_fifo.sv ty_axi_wr.sv fv_axi_wr.sv --top fv_axi_wr
prep -top fv_axi_wr

[files]
../../rtl/pkg/ty_pta_pkg.sv
../../rtl/common/ty_fifo.sv
../../rtl/axi/ty_axi_wr.sv
fv_axi_wr.sv
