rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_valid_delay.sv
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
rtl/common/ty_ram_2p.sv
-f rtl/ty_macro_models.f
rtl/common/ty_fifo_2p.sv
rtl/attn/ty_fp_tables_pkg.sv
rtl/attn/ty_attn_pkg.sv
rtl/attn/ty_fp_mul.sv
rtl/attn/ty_fp_add.sv
rtl/attn/ty_fp_exp.sv
rtl/attn/ty_fp_recip.sv
rtl/attn/ty_attn_bias.sv
rtl/attn/ty_attn_mac.sv
rtl/attn/ty_attn_stage.sv
rtl/attn/ty_attn_sm_ref.sv
rtl/attn/ty_attn_sm_max.sv
rtl/attn/ty_attn_sm_exp.sv
rtl/attn/ty_attn_sm_weight.sv
rtl/attn/ty_attn_softmax.sv
rtl/attn/ty_attn.sv
dv/unit/fp/tb_fp32_pkg.sv
dv/unit/attn/tb_attn.sv
