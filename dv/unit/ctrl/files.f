rtl/pkg/hd_pkg.sv
rtl/pkg/hd_geom_pkg.sv
rtl/ctrl/hd_ctrl_pkg.sv
rtl/if/hd_apb_if.sv
rtl/if/hd_job_if.sv
rtl/if/hd_done_if.sv
rtl/lib/hd_fifo.sv
rtl/lib/hd_ram_2p.sv
rtl/ctrl/hd_ctrl_mul.sv
rtl/ctrl/hd_ctrl_nodes.sv
rtl/ctrl/hd_ctrl_bands.sv
rtl/ctrl/hd_ctrl_regs.sv
rtl/ctrl/hd_ctrl_queue.sv
rtl/ctrl/hd_ctrl_check.sv
rtl/ctrl/hd_ctrl_seq.sv
rtl/ctrl/hd_ctrl.sv
rtl/chk/hd_ctrl_chk.sv
rtl/chk/hd_ctrl_bind.sv
dv/unit/ctrl/ctrl_model_pkg.sv
dv/unit/ctrl/tb_ctrl.sv
dv/unit/ctrl/hd_ctrl_dpi.c
