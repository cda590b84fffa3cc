# =============================================================================
# config.mk
# OpenROAD flow configuration of one encoder unit
# =============================================================================

# The flow places and routes one unit at a time from the netlist that
# syn/synth.sh wrote, because the units have interface ports that the flow's
# own front end cannot take as a top level.
HD_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
HD_UNIT   ?= quant
HD_SYN    ?= $(HD_ROOT)/build/syn
SRAM_REF  := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export DESIGN_NAME         = $(if $(filter %_arb,$(HD_UNIT)),hd_axi_,hd_)$(HD_UNIT)
export DESIGN_NICKNAME     = $(DESIGN_NAME)
export PLATFORM            = ihp-sg13g2
export SYNTH_NETLIST_FILES = $(HD_SYN)/$(HD_UNIT)/netlist.v
export SDC_FILE            = $(HD_ROOT)/syn/hd_syn.sdc
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------

SRAM_NAMES := $(basename $(notdir $(wildcard $(SRAM_REF)/lef/RM_IHPSG13_*.lef)))

export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_NAMES),$(SRAM_REF)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_NAMES),$(SRAM_REF)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_NAMES),$(SRAM_REF)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_NAMES),$(SRAM_REF)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_NAMES),$(SRAM_REF)/lib/$(m)_fast_1p32V_m55C.lib)

# -----------------------------------------------------------------------------
# Floorplan and power
# -----------------------------------------------------------------------------

# The write arbiter of port B has 3,511 ports, more than the perimeter of a
# die at 30% utilization holds at the default spacing of two tracks, and the
# router left 18,582 violations with its pins on adjacent tracks. Its die is
# sized for its pins instead.
export CORNERS           = slow fast
export CORE_UTILIZATION  = $(if $(filter b_wr_arb,$(HD_UNIT)),10,30)
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 40 40
export PDN_TCL           = $(HD_ROOT)/syn/pdn.tcl
export TNS_END_PERCENT   = 100
export USE_FILL          = 1
export NUM_CORES        ?= $(shell nproc)

# Hold checks already carry the clock uncertainty of 0.25 ns, so hold repair
# aims at 0.1 ns beyond it. The repair may add buffers up to half the
# instance count (syn/repair.tcl).
export HOLD_SLACK_MARGIN = 0.1
export PRE_CTS_TCL       = $(HD_ROOT)/syn/repair.tcl

# Abc leaves the reset and other high-fanout nets unbuffered until the
# placement step buffers them, so the floorplan's timing repair would size
# gates against slews of many nanoseconds. It is skipped here, and the
# first timing repair runs after placement.
export REMOVE_ABC_BUFFERS = 1

# The incremental global route after the repair of the routed design failed
# on hd_ingest (GRT-0183, heap underflow in 3D maze routing), so that repair
# is skipped. The repair after the clock tree stands, and the extracted
# timing of the routed design is checked at the end.
export SKIP_INCREMENTAL_REPAIR = 1

# Per-corner slack and the unrouted net count are written after extraction
# for syn/pnr_report.py.
export POST_FINAL_REPORT_TCL = $(HD_ROOT)/syn/signoff.tcl
