# =============================================================================
# mq.sby
# Stuffing rule and interval register of hd_mq
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top hd_mq_formal \
  hd_pkg.sv hd_sym_if.sv hd_fifo.sv hd_mq_pkg.sv hd_mq_len.sv \
  hd_mq_code.sv hd_mq.sv hd_mq_chk.sv hd_mq_code_chk.sv hd_mq_len_chk.sv hd_mq_bind.sv \
  hd_mq_formal.sv
prep -top hd_mq_formal

[files]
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
dv/formal/hd_mq_formal.sv
