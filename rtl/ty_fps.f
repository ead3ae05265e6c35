rtl/fps/ty_fps_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
rtl/common/ty_axil_slave.sv
rtl/common/ty_ram_2p.sv
rtl/common/ty_fifo_2p.sv
rtl/fps/ty_fps_regs.sv
rtl/fps/ty_fps_ctl.sv
rtl/fps/ty_fps_rd.sv
rtl/fps/ty_fps_vox_table.sv
rtl/fps/ty_fps_vox.sv
rtl/fps/ty_fps_accum_div.sv
rtl/fps/ty_fps_accum.sv
rtl/fps/ty_fps_store.sv
rtl/fps/ty_fps_lanes_lane.sv
rtl/fps/ty_fps_lanes_argmax.sv
rtl/fps/ty_fps_lanes.sv
rtl/fps/ty_fps_wr.sv
rtl/fps/ty_fps_top.sv
