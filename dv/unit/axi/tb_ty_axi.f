rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_rr_arb.sv
rtl/axi/ty_axi_rd.sv
rtl/axi/ty_axi_wr.sv
dv/unit/axi/tb_ty_axi.sv
