rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_valid_delay.sv
rtl/attn/ty_fp_tables_pkg.sv
rtl/attn/ty_attn_pkg.sv
rtl/attn/ty_fp_add.sv
rtl/attn/ty_fp_mul.sv
rtl/attn/ty_fp_exp.sv
rtl/attn/ty_fp_recip.sv
dv/unit/fp/tb_fp32_pkg.sv
dv/unit/fp/tb_fp.sv
