`verilator_config
// Package constants serve every unit, so most are unused in any one of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ty_pta_pkg.sv"
// AXI4-Lite protection bits carry no meaning for this block
lint_off -rule UNUSEDSIGNAL -file "*rtl/ty_pta_top.sv" -match "*i_s_axil_*prot*"
// ABORT is the specification's name for the control bit; the clash is with a C++ library name only
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/ty_pta_pkg.sv" -match "*abort*"
// The top's AXI width parameters carry the package names on purpose and are checked equal to them
lint_off -rule VARHIDDEN -file "*rtl/ty_pta_top.sv" -match "*AXI_*_W*"
// Clients that need no write response leave their bits of the response vectors open
lint_off -rule UNUSEDSIGNAL -file "*rtl/ty_pta_top.sv" -match "*wr_done*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ty_pta_top.sv" -match "*wr_pending*"
// The exp unit's valid delay line is 11 stages, past the $past depth that Verilator calls costly
lint_off -rule TICKCOUNT -file "*rtl/common/ty_valid_delay.sv"
