[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS ty_axil_slave.sv tb_axil_props.sv fv_axil.sv --top fv_axil
prep -top fv_axil

[files]
../../rtl/common/ty_axil_slave.sv
../common/tb_axil_props.sv
fv_axil.sv
