# =============================================================================
# M21.sby
# Equivalence of mutant M21 and hd_cbsched_bands
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top hd_cbsched_bands_equiv \
  hd_pkg.sv hd_geom_pkg.sv hd_dist_tables_pkg.sv hd_cbsched_pkg.sv \
  hd_cbsched_bands.sv hd_cbsched_bands_gate.sv hd_cbsched_bands_equiv.sv
prep -top hd_cbsched_bands_equiv
# Bit selects past a vector and table reads past a table give X, which the
# solver would pick on each side alone, so both sides read them as zero.
memory_map
techmap -map +/techmap.v t:$shiftx t:$bmux
opt_clean
setundef -zero

[files]
gold/rtl/pkg/hd_pkg.sv
gold/rtl/pkg/hd_geom_pkg.sv
gold/rtl/coding/hd_dist_tables_pkg.sv
gold/rtl/coding/hd_cbsched_pkg.sv
gold/rtl/coding/hd_cbsched_bands.sv
hd_cbsched_bands_gate.sv gate/rtl/coding/hd_cbsched_bands.sv
formal/hd_cbsched_bands_equiv.sv
