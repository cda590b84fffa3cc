+incdir+dv/model
rtl/pkg/hd_pkg.sv
rtl/if/hd_sym_if.sv
rtl/if/hd_axi_wr_if.sv
rtl/if/hd_lane_if.sv
rtl/lib/hd_fifo.sv
rtl/lib/hd_ram_1p.sv
rtl/lib/hd_ram_2p.sv
rtl/coding/hd_dist_tables_pkg.sv
rtl/coding/hd_bpc_pkg.sv
rtl/coding/hd_bpc_column.sv
rtl/coding/hd_bpc_skip.sv
rtl/coding/hd_bpc_emit.sv
rtl/coding/hd_bpc_reads.sv
rtl/coding/hd_bpc_visit.sv
rtl/coding/hd_bpc_window.sv
rtl/coding/hd_bpc_pass.sv
rtl/coding/hd_bpc_summary.sv
rtl/coding/hd_bpc_arbiter.sv
rtl/coding/hd_bpc.sv
rtl/coding/hd_mq_pkg.sv
rtl/coding/hd_mq_len.sv
rtl/coding/hd_mq_code.sv
rtl/coding/hd_mq.sv
rtl/coding/hd_rdhull.sv
rtl/coding/hd_lane_wr.sv
rtl/coding/hd_lane.sv
rtl/chk/hd_mq_chk.sv
rtl/chk/hd_mq_code_chk.sv
rtl/chk/hd_mq_len_chk.sv
rtl/chk/hd_mq_bind.sv
rtl/chk/hd_rdhull_chk.sv
rtl/chk/hd_rdhull_bind.sv
rtl/chk/hd_lane_wr_chk.sv
rtl/chk/hd_lane_chk.sv
rtl/chk/hd_lane_perf_chk.sv
rtl/chk/hd_lane_bind.sv
dv/model/hd_model_pkg.sv
dv/unit/lane/tb_lane.sv
