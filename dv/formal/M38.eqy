# =============================================================================
# M38.eqy
# Mutant M38 against hd_ctrl_check
# =============================================================================

# The multiplier and the band walk are unchanged, so both sides keep them as
# the same black boxes.
[gold]
read_slang --top hd_ctrl_check gold/rtl/pkg/hd_pkg.sv gold/rtl/pkg/hd_geom_pkg.sv gold/rtl/ctrl/hd_ctrl_pkg.sv gold/rtl/ctrl/hd_ctrl_mul.sv gold/rtl/ctrl/hd_ctrl_nodes.sv gold/rtl/ctrl/hd_ctrl_bands.sv gold/rtl/ctrl/hd_ctrl_check.sv
blackbox hd_ctrl_mul hd_ctrl_bands
prep -top hd_ctrl_check
memory_map
opt_clean

[gate]
read_slang --top hd_ctrl_check gate/rtl/pkg/hd_pkg.sv gate/rtl/pkg/hd_geom_pkg.sv gate/rtl/ctrl/hd_ctrl_pkg.sv gate/rtl/ctrl/hd_ctrl_mul.sv gate/rtl/ctrl/hd_ctrl_nodes.sv gate/rtl/ctrl/hd_ctrl_bands.sv gate/rtl/ctrl/hd_ctrl_check.sv
blackbox hd_ctrl_mul hd_ctrl_bands
prep -top hd_ctrl_check
memory_map
opt_clean

# The SIZ fields of the job and the main header copy differ in the depth of
# unused components, so both stay inside the partition that compares them,
# and so does comp_used, which ties the unused components to the count.
[match *]
gold-nomatch comp_used
gold-nomatch job_siz
gold-nomatch main_siz

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
