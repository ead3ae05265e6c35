rtl/pkg/ty_pta_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_valid_delay.sv
rtl/common/ty_rr_arb.sv
rtl/common/ty_ram_macro.sv
rtl/common/ty_ram_sp.sv
rtl/common/ty_fifo_ram.sv
rtl/common/ty_ram_2p.sv
rtl/common/ty_fifo_2p.sv
rtl/common/ty_stream_rd.sv
rtl/common/ty_axil_slave.sv
rtl/cmd/ty_regs.sv
rtl/cmd/ty_cmd_check.sv
rtl/cmd/ty_cmd.sv
rtl/axi/ty_axi_rd.sv
rtl/axi/ty_axi_wr.sv
rtl/build/ty_build_coalesce.sv
rtl/build/ty_build.sv
rtl/hash/ty_hash_rows_pkg.sv
rtl/hash/ty_hash_pkg.sv
rtl/hash/ty_hash_stash.sv
rtl/hash/ty_hash_insert.sv
rtl/hash/ty_hash_walk.sv
rtl/hash/ty_hash_lookup.sv
rtl/hash/ty_hash_pages.sv
rtl/hash/ty_hash_expand.sv
rtl/hash/ty_hash.sv
rtl/qry/ty_qry.sv
rtl/kvc/ty_kvc_pkg.sv
rtl/kvc/ty_kvc_lru.sv
rtl/kvc/ty_kvc_tags.sv
rtl/kvc/ty_kvc_class.sv
rtl/kvc/ty_kvc_fill.sv
rtl/kvc/ty_kvc_banks.sv
rtl/kvc/ty_kvc_list.sv
rtl/kvc/ty_kvc_group.sv
rtl/kvc/ty_kvc_cand.sv
rtl/kvc/ty_kvc_gather.sv
rtl/kvc/ty_kvc.sv
rtl/dist/ty_dist_pkg.sv
rtl/dist/ty_dist.sv
rtl/topk/ty_topk_pkg.sv
rtl/topk/ty_topk_ce.sv
rtl/topk/ty_topk_sort16.sv
rtl/topk/ty_topk_merge.sv
rtl/topk/ty_topk_sched.sv
rtl/topk/ty_topk.sv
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
rtl/out/ty_out_pkg.sv
rtl/out/ty_out.sv
rtl/ty_pta_top.sv
