`verilator_config
// Package constants serve every unit, so most are unused in any one of them
lint_off -rule UNUSEDPARAM -file "*rtl/fps/ty_fps_pkg.sv"
// Only bits 11:0 of each splitmix64 row form a bucket row
lint_off -rule UNUSEDSIGNAL -file "*rtl/fps/ty_fps_pkg.sv" -match "*mixed*"
// AXI4-Lite protection bits carry no meaning for this block
lint_off -rule UNUSEDSIGNAL -file "*rtl/fps/ty_fps_top.sv" -match "*i_s_axil_*prot*"
// Every burst has ID 0 and responses come back in order, so rid and bid are not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/fps/ty_fps_rd.sv" -match "*i_m_axi_rid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fps/ty_fps_wr.sv" -match "*i_m_axi_bid*"
// Addresses are 16-byte aligned by the job checks, so bits 3:0 are not used
lint_off -rule UNUSEDSIGNAL -file "*rtl/fps/ty_fps_rd.sv" -match "*i_addr*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fps/ty_fps_wr.sv" -match "*i_*_addr*"
// A beat holds a point in bytes 0 to 5 and at 8-byte stride another in bytes 8 to 13
lint_off -rule UNUSEDSIGNAL -file "*rtl/fps/ty_fps_rd.sv" -match "*i_m_axi_rdata*"
// Control checks the job but leaves the representative and the edge to the voxel units
lint_off -rule UNUSEDSIGNAL -file "*rtl/fps/ty_fps_ctl.sv" -match "*i_job*"
