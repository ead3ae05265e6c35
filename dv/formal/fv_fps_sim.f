rtl/fps/ty_fps_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_ram_sp.sv
rtl/common/ty_ram_macro.sv
-f rtl/ty_macro_models.f
rtl/common/ty_ram_2p.sv
rtl/common/ty_fifo_2p.sv
rtl/fps/ty_fps_rd.sv
rtl/fps/ty_fps_wr.sv
rtl/fps/ty_fps_vox_table.sv
dv/formal/fv_fps_wr_props.sv
dv/formal/fv_fps_rd_props.sv
dv/formal/fv_fps_table_props.sv
dv/formal/fv_fps_wr.sv
dv/formal/fv_fps_rd.sv
dv/formal/fv_fps_table.sv
dv/formal/fv_fps_wr_tb.sv
dv/formal/fv_fps_rd_tb.sv
dv/formal/fv_fps_table_tb.sv
