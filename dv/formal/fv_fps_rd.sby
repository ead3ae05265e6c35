[tasks]
prove
reach

[options]
prove: mode bmc
reach: mode cover
depth 13

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS ty_fps_pkg.sv ty_fakeregfile_model.sv fakeregfile_64x64.sv ty_ram_2p.sv ty_fifo.sv ty_fifo_2p.sv ty_skid.sv ty_fps_rd.sv fv_fps_rd_props.sv fv_fps_rd.sv --top fv_fps_rd
reach: read_slang -D COVER -D FORMAL -D SYNTHESIS ty_fps_pkg.sv ty_fakeregfile_model.sv fakeregfile_64x64.sv ty_ram_2p.sv ty_fifo.sv ty_fifo_2p.sv ty_skid.sv ty_fps_rd.sv fv_fps_rd_props.sv fv_fps_rd.sv --top fv_fps_rd
prep -top fv_fps_rd

[files]
../../rtl/fps/ty_fps_pkg.sv
../../rtl/common/models/ty_fakeregfile_model.sv
../../rtl/common/models/fakeregfile_64x64.sv
../../rtl/common/ty_ram_2p.sv
../../rtl/common/ty_fifo.sv
../../rtl/common/ty_fifo_2p.sv
../../rtl/common/ty_skid.sv
../../rtl/fps/ty_fps_rd.sv
fv_fps_rd_props.sv
fv_fps_rd.sv
