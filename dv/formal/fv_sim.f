rtl/pkg/ty_pta_pkg.sv
rtl/kvc/ty_kvc_pkg.sv
rtl/common/ty_fifo.sv
rtl/common/ty_skid.sv
rtl/common/ty_rr_arb.sv
rtl/axi/ty_axi_rd.sv
rtl/axi/ty_axi_wr.sv
rtl/cmd/ty_cmd_check.sv
rtl/cmd/ty_cmd.sv
rtl/kvc/ty_kvc_lru.sv
rtl/kvc/ty_kvc_tags.sv
dv/formal/fv_queue.sv
dv/formal/fv_axi_rd.sv
dv/formal/fv_axi_wr.sv
dv/formal/fv_cmd.sv
dv/formal/fv_lru_shape.sv
dv/formal/fv_lru.sv
dv/formal/fv_kvc_tags.sv
dv/formal/fv_sel_store.sv
dv/formal/fv_queue_tb.sv
dv/formal/fv_axi_rd_tb.sv
dv/formal/fv_axi_wr_tb.sv
dv/formal/fv_cmd_tb.sv
dv/formal/fv_lru_tb.sv
dv/formal/fv_kvc_tags_tb.sv
dv/formal/fv_sel_store_tb.sv
