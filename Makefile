# =============================================================================
# Makefile
# Lint, test, elaboration and synthesis entry points
# =============================================================================

SHELL       := /bin/bash
TOP         := hd_top
FILELIST    := rtl/hd_top.f
BUILD       := build
JOBS        ?= $(shell nproc)
export TMPDIR ?= /tmp
# One object cache for the test builds and the mutant copies
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache

# Builds checked by lint and elab: the shipped one, the smallest and a middle one
BUILDS      := default small mid
PARAMS_default :=
PARAMS_small   := -GNUM_CODERS=4 -GCB_MAX_LOG2=4 -GLEVELS_MAX=1
PARAMS_mid     := -GNUM_CODERS=8 -GCB_MAX_LOG2=5 -GLEVELS_MAX=3

.PHONY: all ci lint lint-verilator lint-slang test coverage perf elab formal mutants synth memories pnr gate tables clean

all: ci

# The test command: static checks and proofs side by side, then mutants,
# then the tests on coverage builds, then the coverage check. The check runs
# even when a test fails, so the figure is always in the log. Each stage
# prints its wall and CPU seconds.
STAGE_TIME = TIMEFORMAT="ci stage $(1): %0R s wall, %0U s user, %0S s sys";

ci:
	@$(call STAGE_TIME,lint elab formal) time $(MAKE) -j $(STATIC_JOBS) formal elab lint
	@$(call STAGE_TIME,mutants) time $(MAKE) mutants COVERAGE=1
	@$(call STAGE_TIME,test) time $(MAKE) test COVERAGE=1; status=$$?; \
	  $(call STAGE_TIME,coverage) time $(MAKE) coverage && exit $$status

# The longest proofs and the default build's elaboration start first. The
# three elaborations together peak near 8 GB, so no more run at once than
# there are cores.
STATIC_JOBS ?= $(shell n=$(JOBS); [ $$n -gt 4 ] && n=4; echo $$n)

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))

lint-verilator-%:
	@echo "verilator lint: $* build"
	@verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(FILELIST) \
	  --top-module $(TOP) $(PARAMS_$*)

lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-slang-%:
	@echo "slang lint: $* build"
	@slang -q --top $(TOP) -f $(FILELIST) $(PARAMS_$*)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# TEST_BUILD gives a separate build folder, so that several test runs can
# share one checkout
TEST_BUILD  ?= $(BUILD)/test

# JJ2000, the third decoder of the top-level tests, from the local Maven
# repository, where .ci/run places it
JJ2000_REPO ?= $(HOME)/.m2/repository/com/github/jai-imageio
export HD_JJ2000_CLASSPATH ?= $(JJ2000_REPO)/jai-imageio-jpeg2000/1.4.0/jai-imageio-jpeg2000-1.4.0.jar:$(JJ2000_REPO)/jai-imageio-core/1.4.0/jai-imageio-core-1.4.0.jar

# COVERAGE=1 builds every testbench with line and user coverage, and each
# test writes its own data file for make coverage
test:
	python3 scripts/run_tests.py --jobs $(JOBS) --build $(TEST_BUILD) $(if $(T),--only $(T)) \
	  $(if $(COVERAGE),--coverage)

# Merges the data of the last make test COVERAGE=1 and checks the target
coverage:
	python3 scripts/coverage.py --build $(TEST_BUILD)

# Target-tile throughput and MQ busy figures (outside CI): lossless with one
# layer and 9/7 with sixteen budgeted layers, each with 64x64 and 32x32
# blocks, at the target tiles' load and at 11.5 to 12 pairs a sample, the
# period of back-to-back 64x64 tiles, lossless and 9/7, a target-size ROI
# tile beyond the pass cache, and 1,024 x 1,024 tiles of 16x16 blocks (one
# component) and 64x64 blocks (three components)
perf:
	python3 scripts/run_tests.py --list perf.list --jobs $(JOBS) --timeout 7200 --build $(TEST_BUILD)
	@grep -h "PERF " $(TEST_BUILD)/top/perf_*.log

# Longer top-level seed lists and the middle build (outside CI)
.PHONY: regress
regress:
	python3 scripts/run_tests.py --list regress.list --jobs $(JOBS) --timeout 3600 --build $(TEST_BUILD)

# -----------------------------------------------------------------------------
# Elaboration and synthesis
# -----------------------------------------------------------------------------

# read_slang ties an undriven net to an undefined constant, so after the
# undefined-mux cleanup a module-level net still tied to x is undriven. Only
# opt_expr runs: the full opt loop folded constant flop bits a few at a time
# for over a hundred iterations and had not ended after half an hour. A
# lighter cleanup can only leave more x ties to report, never fewer.
elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: no latch, loop, undriven or multiply driven net"

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "yosys elab: $* build"
	@params="$(PARAMS_$*)"; \
	yosys -q -l $(BUILD)/elab/$*.log -p "read_slang -f $(FILELIST) --top $(TOP) $${params//-G/-G }; \
	  hierarchy -top $(TOP); proc; opt_expr -mux_undef; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	  write_rtlil $(BUILD)/elab/$*.il" \
	  > /dev/null || { tail -20 $(BUILD)/elab/$*.log; exit 1; }
	@if grep -nE "^  connect \\\\[^ .]+ [0-9]+'[01xz]*x" $(BUILD)/elab/$*.il; then \
	  echo "elab: undriven net in the $* build"; exit 1; \
	fi

# -----------------------------------------------------------------------------
# Formal proofs (each sby file fails on a failed, undecided or errored task)
# -----------------------------------------------------------------------------

FORMAL := cbsched mq

formal: $(addprefix formal-,$(FORMAL))

formal-%:
	@mkdir -p $(BUILD)/formal
	@echo "sby: $*"
	@sby -f dv/formal/$*.sby --prefix $(BUILD)/formal/$* > $(BUILD)/formal/$*.log 2>&1 \
	  || { tail -20 $(BUILD)/formal/$*.log; exit 1; }
	@grep -E "DONE" $(BUILD)/formal/$*.log

# -----------------------------------------------------------------------------
# Mutants (deliberate test bugs, applied to copies; see dv/mutants.tsv)
# -----------------------------------------------------------------------------

# Up to four mutants at once, fewer on a machine with fewer cores
MUTANT_JOBS ?= $(shell n=$(JOBS); [ $$n -gt 4 ] && n=4; echo $$n)

# The equivalence proofs run first, so a row reported as equivalent always
# has a passing proof in the same run.
mutants: equiv
	python3 scripts/mutants.py run --jobs $(MUTANT_JOBS) $(if $(COVERAGE),--coverage)

# Each mutant named in EQUIV has dv/formal/<id>.sby, a miter of the unchanged
# unit and its mutated copy. The proof fails on a failed, undecided or
# errored task.
EQUIV := M21 M38

.PHONY: equiv
equiv: $(addprefix equiv-,$(EQUIV))

equiv-%:
	@mkdir -p $(BUILD)/equiv
	@echo "sby: $*"
	@python3 scripts/mutants.py copy --only $* --dest $(BUILD)/equiv
	@rm -rf $(BUILD)/equiv/$*/formal && cp -r dv/formal $(BUILD)/equiv/$*/formal
	@cd $(BUILD)/equiv/$* && sby -f formal/$*.sby --prefix proof > sby.log 2>&1 \
	  || { tail -20 sby.log; exit 1; }
	@grep -E "DONE \(PASS" $(BUILD)/equiv/$*/sby.log

# -----------------------------------------------------------------------------
# Synthesis and layout (outside CI)
# -----------------------------------------------------------------------------

synth:
	syn/synth.sh $(U)

# Memory table and macro area budgets from an elaboration alone, in seconds
# (B=small or B=mid for the other builds)
memories:
	python3 syn/memories.py $(PARAMS_$(or $(B),default))

# Every unit through the OpenROAD flow, one at a time, the lane once for all
# sixteen (U=ingest for one unit, B=small for the small build's netlists)
PNR_UNITS := a_rd_arb a_wr_arb b_rd_arb b_wr_arb ingest cs ctrl quant dwt cbsched lane t2 rate
PNR_BUILD  = $(or $(B),default)

pnr:
	@status=0; \
	for unit in $(or $(U),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	python3 syn/pnr_report.py $(BUILD)/pnr/$(PNR_BUILD) $(or $(U),$(PNR_UNITS)) || status=1; \
	exit $$status

# The unit netlists of each build go to build/syn_<build>, apart from those
# of make synth, and make gate shares the small build's folder.
pnr-%:
	BUILD_DIR=$(CURDIR)/$(BUILD)/syn_$(PNR_BUILD) SYNTH_SUMMARY=0 \
	  SYNTH_PARAMS="$(subst -G,-G ,$(PARAMS_$(PNR_BUILD)))" syn/synth.sh $*
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$(PNR_BUILD) \
	  HD_SYN=$(CURDIR)/$(BUILD)/syn_$(PNR_BUILD) HD_UNIT=$*

# Gate-level runs of the small build: reset from unknown state in Icarus and
# one top-level test in Verilator (outside CI)
gate:
	GATE_PARAMS="$(subst -G,-G ,$(PARAMS_small))" GATE_SYN_DIR=$(CURDIR)/$(BUILD)/syn_small \
	  GATE_DIR=$(CURDIR)/$(BUILD)/gate syn/gate.sh

tables:
	python3 scripts/gen_tables.py

# Reconstruction error of the 9/7 and ICT constant widths against the double
# model: the sweep at the finest steps, then the tiles of lossy_random
.PHONY: widths
widths:
	python3 scripts/dwt_width.py
	python3 scripts/dwt_width.py --random 40

clean:
	rm -rf $(BUILD)
