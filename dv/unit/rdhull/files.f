+incdir+dv/model
rtl/pkg/hd_pkg.sv
rtl/lib/hd_ram_1p.sv
rtl/lib/hd_ram_2p.sv
rtl/coding/hd_dist_tables_pkg.sv
rtl/coding/hd_mq_pkg.sv
rtl/coding/hd_rdhull.sv
rtl/chk/hd_rdhull_chk.sv
rtl/chk/hd_rdhull_bind.sv
dv/model/hd_model_pkg.sv
dv/unit/rdhull/tb_rdhull.sv
