-f rtl/hd_top.f
-f rtl/hd_chk.f
+incdir+dv/model
+incdir+dv/tb
dv/model/hd_model_pkg.sv
dv/tb/hd_tb_pkg.sv
dv/tb/hd_tb_apb_if.sv
dv/tb/hd_tb_axi_if.sv
dv/tb/hd_tb_axi_chk.sv
dv/tb/hd_tb_dpi.c
dv/top/tb_top.sv
dv/top/top_mid/tb_top_mid.sv
