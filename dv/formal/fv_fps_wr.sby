[tasks]
prove
progress
reach

[options]
prove: mode bmc
progress: mode bmc
prove: depth 14
progress: depth 48
reach: mode cover
reach: depth 14

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS ty_fps_pkg.sv ty_fifo.sv ty_skid.sv ty_fps_wr.sv fv_fps_wr_props.sv fv_fps_wr.sv --top fv_fps_wr
reach: read_slang -D FORMAL -D SYNTHESIS -D COVER ty_fps_pkg.sv ty_fifo.sv ty_skid.sv ty_fps_wr.sv fv_fps_wr_props.sv fv_fps_wr.sv --top fv_fps_wr
progress: read_slang -D FORMAL -D SYNTHESIS -D PROGRESS ty_fps_pkg.sv ty_fifo.sv ty_skid.sv ty_fps_wr.sv fv_fps_wr_props.sv fv_fps_wr.sv --top fv_fps_wr
prep -top fv_fps_wr
memory_map
opt -fast

[files]
../../build/formal/gen/rec8/ty_fps_pkg.sv
../../rtl/common/ty_fifo.sv
../../rtl/common/ty_skid.sv
../../rtl/fps/ty_fps_wr.sv
fv_fps_wr_props.sv
fv_fps_wr.sv
