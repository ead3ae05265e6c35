+incdir+dv/unit/cmd
rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_rr_arb.sv
rtl/common/ty_axil_slave.sv
rtl/axi/ty_axi_rd.sv
rtl/axi/ty_axi_wr.sv
rtl/cmd/ty_cmd_check.sv
rtl/cmd/ty_cmd.sv
rtl/cmd/ty_regs.sv
dv/unit/cmd/tb_ty_cmd.sv
