// =============================================================================
// hd_chk.f
// Bound checkers of every unit, for tests
// =============================================================================

// ----------------------------------------------------------------------------
// Checkers
// ----------------------------------------------------------------------------
rtl/chk/hd_axi_rd_chk.sv
rtl/chk/hd_axi_wr_chk.sv
rtl/chk/hd_ctrl_chk.sv
rtl/chk/hd_ingest_chk.sv
rtl/chk/hd_dwt_chk.sv
rtl/chk/hd_quant_chk.sv
rtl/chk/hd_cbsched_chk.sv
rtl/chk/hd_bpc_chk.sv
rtl/chk/hd_bpc_pass_chk.sv
rtl/chk/hd_mq_chk.sv
rtl/chk/hd_mq_code_chk.sv
rtl/chk/hd_mq_len_chk.sv
rtl/chk/hd_rdhull_chk.sv
rtl/chk/hd_lane_wr_chk.sv
rtl/chk/hd_lane_chk.sv
rtl/chk/hd_lane_perf_chk.sv
rtl/chk/hd_rate_chk.sv
rtl/chk/hd_rate_perf_chk.sv
rtl/chk/hd_rate_load_chk.sv
rtl/chk/hd_t2_chk.sv
rtl/chk/hd_t2_coder_chk.sv
rtl/chk/hd_t2_fetch_chk.sv
rtl/chk/hd_t2_iter_chk.sv
rtl/chk/hd_t2_perf_chk.sv
rtl/chk/hd_t2_fill_chk.sv
rtl/chk/hd_rate_records_chk.sv
rtl/chk/hd_ram_banked_chk.sv
rtl/chk/hd_rate_slots_chk.sv
rtl/chk/hd_cs_chk.sv

// ----------------------------------------------------------------------------
// Binds
// ----------------------------------------------------------------------------
rtl/chk/hd_axi_bind.sv
rtl/chk/hd_ctrl_bind.sv
rtl/chk/hd_ingest_bind.sv
rtl/chk/hd_dwt_bind.sv
rtl/chk/hd_quant_bind.sv
rtl/chk/hd_cbsched_bind.sv
rtl/chk/hd_bpc_bind.sv
rtl/chk/hd_mq_bind.sv
rtl/chk/hd_rdhull_bind.sv
rtl/chk/hd_lane_bind.sv
rtl/chk/hd_rate_bind.sv
rtl/chk/hd_t2_bind.sv
rtl/chk/hd_t2_fill_bind.sv
rtl/chk/hd_state_bind.sv
rtl/chk/hd_cs_bind.sv
