rtl/pkg/hd_pkg.sv
rtl/if/hd_job_if.sv
rtl/if/hd_done_if.sv
rtl/if/hd_axi_wr_if.sv
rtl/if/hd_pkt_if.sv
rtl/lib/hd_fifo.sv
rtl/packet/hd_cs_pkg.sv
rtl/packet/hd_cs_pack.sv
rtl/packet/hd_cs_wr.sv
rtl/packet/hd_cs.sv
rtl/chk/hd_cs_chk.sv
rtl/chk/hd_cs_bind.sv
+incdir+dv/model
dv/model/hd_model_pkg.sv
dv/unit/cs/tb_cs.sv
