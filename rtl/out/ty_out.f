rtl/out/ty_out_pkg.sv
rtl/out/ty_out.sv
