rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/axi/ty_axi_wr.sv
rtl/cmd/ty_cmd_check.sv
rtl/cmd/ty_cmd.sv
dv/formal/fv_queue.sv
dv/formal/fv_axi_wr.sv
dv/formal/fv_cmd.sv
dv/formal/fv_queue_tb.sv
dv/formal/fv_axi_wr_tb.sv
dv/formal/fv_cmd_tb.sv
