[tasks]
proof
ready_early

[options]
mode prove

[engines]
abc pdr

[script]
proof: read_slang -D FORMAL -D SYNTHESIS ty_pta_pkg.sv ty_cmd_check.sv ty_cmd.sv fv_cmd.sv --top fv_cmd
ready_early: read_slang -D FORMAL -D SYNTHESIS -D EARLY_READY ty_pta_pkg.sv ty_cmd_check.sv ty_cmd.sv fv_cmd.sv --top fv_cmd
prep -top fv_cmd

[files]
../../rtl/pkg/ty_pta_pkg.sv
../../rtl/cmd/ty_cmd_check.sv
../../rtl/cmd/ty_cmd.sv
fv_cmd.sv
