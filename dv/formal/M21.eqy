# =============================================================================
# M21.eqy
# Mutant M21 against hd_cbsched_bands
# =============================================================================

[gold]
read_slang --top hd_cbsched_bands gold/rtl/pkg/hd_pkg.sv gold/rtl/pkg/hd_geom_pkg.sv gold/rtl/coding/hd_dist_tables_pkg.sv gold/rtl/coding/hd_cbsched_pkg.sv gold/rtl/coding/hd_cbsched_bands.sv
prep -top hd_cbsched_bands
memory_map
opt_clean

[gate]
read_slang --top hd_cbsched_bands gate/rtl/pkg/hd_pkg.sv gate/rtl/pkg/hd_geom_pkg.sv gate/rtl/coding/hd_dist_tables_pkg.sv gate/rtl/coding/hd_cbsched_pkg.sv gate/rtl/coding/hd_cbsched_bands.sv
prep -top hd_cbsched_bands
memory_map
opt_clean

# The walk state stays inside the partition of product, because across may
# differ wherever down is zero and step is bounded only by the state.
[match *]
gold-nomatch across
gold-nomatch down
gold-nomatch state
gold-nomatch step

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
