rtl/dist/ty_dist_pkg.sv
rtl/dist/ty_dist.sv
