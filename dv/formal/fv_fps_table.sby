[tasks]
bmc
bmc_buf2
reach
prove

[options]
bmc: mode bmc
bmc: depth 16
bmc_buf2: mode bmc
bmc_buf2: depth 18
reach: mode cover
reach: depth 18
prove: mode prove

[engines]
bmc: smtbmc yices
bmc_buf2: smtbmc yices
reach: smtbmc yices
prove: abc pdr

[script]
bmc: read_slang -D FORMAL -D SYNTHESIS ty_fps_pkg.sv ty_ram_sp.sv ty_fps_vox_table.sv fv_fps_table_props.sv fv_fps_table.sv --top fv_fps_table
reach: read_slang -D FORMAL -D SYNTHESIS -D COVER ty_fps_pkg.sv ty_ram_sp.sv ty_fps_vox_table.sv fv_fps_table_props.sv fv_fps_table.sv --top fv_fps_table -G BUFFER_DEPTH=2
prove: read_slang -D FORMAL -D SYNTHESIS ty_fps_pkg.sv ty_ram_sp.sv ty_fps_vox_table.sv fv_fps_table_props.sv fv_fps_table.sv --top fv_fps_table
bmc_buf2: read_slang -D FORMAL -D SYNTHESIS ty_fps_pkg.sv ty_ram_sp.sv ty_fps_vox_table.sv fv_fps_table_props.sv fv_fps_table.sv --top fv_fps_table -G BUFFER_DEPTH=2
prep -top fv_fps_table
memory_map
opt -fast

[files]
../../build/formal/gen/table8/ty_fps_pkg.sv
../../rtl/common/ty_ram_sp.sv
../../rtl/fps/ty_fps_vox_table.sv
fv_fps_table_props.sv
fv_fps_table.sv
