rtl/lhr/ty_lhr_pkg.sv
-f rtl/ty_macro_models.f
dv/gate/tb_lhr_gate_reset.sv
