rtl/common/ty_axil_slave.sv
dv/common/tb_axil_props.sv
dv/formal/fv_axil.sv
dv/formal/fv_axil_tb.sv
