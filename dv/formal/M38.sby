# =============================================================================
# M38.sby
# Equivalence of mutant M38 and hd_ctrl_check
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top hd_ctrl_check_equiv \
  hd_pkg.sv hd_geom_pkg.sv hd_ctrl_pkg.sv hd_ctrl_mul.sv hd_ctrl_nodes.sv hd_ctrl_bands.sv \
  hd_ctrl_check.sv hd_ctrl_check_gate.sv hd_ctrl_check_equiv.sv
prep -top hd_ctrl_check_equiv
# Bit selects past a vector and table reads past a table give X, which the
# solver would pick on each side alone, so both sides read them as zero.
memory_map
techmap -map +/techmap.v t:$shiftx t:$bmux
opt_clean
setundef -zero

[files]
gold/rtl/pkg/hd_pkg.sv
gold/rtl/pkg/hd_geom_pkg.sv
gold/rtl/ctrl/hd_ctrl_pkg.sv
gold/rtl/ctrl/hd_ctrl_mul.sv
gold/rtl/ctrl/hd_ctrl_nodes.sv
gold/rtl/ctrl/hd_ctrl_bands.sv
gold/rtl/ctrl/hd_ctrl_check.sv
hd_ctrl_check_gate.sv gate/rtl/ctrl/hd_ctrl_check.sv
formal/hd_ctrl_check_equiv.sv
