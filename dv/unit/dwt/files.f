rtl/pkg/hd_pkg.sv
rtl/pkg/hd_geom_pkg.sv
rtl/if/hd_job_if.sv
rtl/if/hd_pix_if.sv
rtl/if/hd_coef_if.sv
rtl/lib/hd_fifo.sv
rtl/lib/hd_ram_2p.sv
rtl/front/hd_dwt_pkg.sv
rtl/front/hd_dwt_out.sv
rtl/front/hd_dwt_cmul.sv
rtl/front/hd_dwt_vpair.sv
rtl/front/hd_dwt_hpair.sv
rtl/front/hd_dwt_lift.sv
rtl/front/hd_dwt.sv
rtl/chk/hd_dwt_chk.sv
rtl/chk/hd_dwt_bind.sv
dv/unit/dwt/tb_dwt_pkg.sv
dv/unit/dwt/tb_dwt.sv
