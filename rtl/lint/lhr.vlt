`verilator_config
// Package constants serve every unit, so most are unused in any one of them
lint_off -rule UNUSEDPARAM -file "*rtl/lhr/ty_lhr_pkg.sv"
// AXI4-Lite protection bits carry no meaning for this block
lint_off -rule UNUSEDSIGNAL -file "*rtl/lhr/ty_lhr_top.sv" -match "*i_s_axil_*prot*"
// Every burst has ID 0 and responses come back in order, so bid is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/lhr/ty_lhr_top.sv" -match "*i_m_axi_bid*"
