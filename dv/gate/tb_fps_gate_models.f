rtl/fps/ty_fps_pkg.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/models/fakeregfile_64x64.sv
