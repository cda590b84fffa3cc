+incdir+dv/model
rtl/pkg/hd_pkg.sv
rtl/if/hd_sym_if.sv
rtl/lib/hd_fifo.sv
rtl/coding/hd_mq_pkg.sv
rtl/coding/hd_mq_len.sv
rtl/coding/hd_mq_code.sv
rtl/coding/hd_mq.sv
rtl/chk/hd_mq_chk.sv
rtl/chk/hd_mq_code_chk.sv
rtl/chk/hd_mq_len_chk.sv
rtl/chk/hd_mq_bind.sv
dv/model/hd_model_pkg.sv
dv/unit/mq/tb_mq.sv
