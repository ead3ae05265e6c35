`verilator_config
// Package constants serve every unit, so most are unused in any one of them
lint_off -rule UNUSEDPARAM -file "*rtl/fps/ty_fps_pkg.sv"
// AXI4-Lite protection bits carry no meaning for this block
lint_off -rule UNUSEDSIGNAL -file "*rtl/fps/ty_fps_top.sv" -match "*i_s_axil_*prot*"
