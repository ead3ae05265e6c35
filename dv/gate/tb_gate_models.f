rtl/pkg/ty_pta_pkg.sv
-f rtl/ty_macro_models.f
