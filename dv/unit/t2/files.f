rtl/pkg/hd_pkg.sv
rtl/pkg/hd_geom_pkg.sv
rtl/packet/hd_t2_pkg.sv
rtl/rate/hd_rate_pkg.sv
rtl/if/hd_job_if.sv
rtl/if/hd_done_if.sv
rtl/if/hd_axi_rd_if.sv
rtl/if/hd_alloc_if.sv
rtl/if/hd_pkt_if.sv
rtl/if/hd_t2_walk_if.sv
rtl/if/hd_t2_contrib_if.sv
rtl/if/hd_t2_hdr_if.sv
rtl/lib/hd_fifo.sv
rtl/lib/hd_ram_1p.sv
rtl/lib/hd_ram_2p.sv
rtl/lib/hd_ram_banked.sv
rtl/packet/hd_t2_fetch.sv
rtl/packet/hd_t2_reads.sv
rtl/packet/hd_t2_output.sv
rtl/packet/hd_t2_level.sv
rtl/packet/hd_t2_pack.sv
rtl/packet/hd_t2_coder.sv
rtl/packet/hd_t2_geom.sv
rtl/packet/hd_t2_iter.sv
rtl/packet/hd_t2_walk.sv
rtl/packet/hd_t2_fill.sv
rtl/packet/hd_t2_parts.sv
rtl/packet/hd_t2_ahead.sv
rtl/packet/hd_t2_block.sv
rtl/packet/hd_t2_engine.sv
rtl/packet/hd_t2.sv
rtl/rate/hd_rate_cache.sv
rtl/rate/hd_rate_load.sv
rtl/rate/hd_rate_stream.sv
rtl/rate/hd_rate_step.sv
rtl/rate/hd_rate_blocks.sv
rtl/rate/hd_rate_walk.sv
rtl/rate/hd_rate_tally.sv
rtl/rate/hd_rate_records.sv
rtl/rate/hd_rate_port.sv
rtl/rate/hd_rate_slots.sv
rtl/rate/hd_rate_reader.sv
rtl/rate/hd_rate_window.sv
rtl/rate/hd_rate_segments.sv
rtl/rate/hd_rate_beat.sv
rtl/rate/hd_rate_bound.sv
rtl/rate/hd_rate_source.sv
rtl/rate/hd_rate_ctrl.sv
rtl/rate/hd_rate_job.sv
rtl/rate/hd_rate.sv
rtl/chk/hd_t2_chk.sv
rtl/chk/hd_t2_coder_chk.sv
rtl/chk/hd_t2_fetch_chk.sv
rtl/chk/hd_t2_iter_chk.sv
rtl/chk/hd_t2_perf_chk.sv
rtl/chk/hd_t2_fill_chk.sv
rtl/chk/hd_rate_records_chk.sv
rtl/chk/hd_ram_banked_chk.sv
rtl/chk/hd_rate_slots_chk.sv
rtl/chk/hd_t2_bind.sv
rtl/chk/hd_rate_chk.sv
rtl/chk/hd_rate_perf_chk.sv
rtl/chk/hd_rate_load_chk.sv
rtl/chk/hd_rate_bind.sv
rtl/chk/hd_t2_fill_bind.sv
rtl/chk/hd_state_bind.sv
+incdir+dv/model
dv/model/hd_model_pkg.sv
dv/unit/t2/t2_mem.sv
dv/unit/t2/tb_t2.sv
