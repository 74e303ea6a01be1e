# Otoro-TF build and test entry points

SHELL := /bin/bash
NPROC ?= $(shell nproc)
BUILD ?= build
VEXTRA ?=
PYTHON ?= python3
VERILATOR ?= verilator
YOSYS ?= yosys
export TMPDIR ?= /tmp

# Shipped builds as FIT_D0/HIT_DROP_REFIT pairs
BUILDS := 1/1 1/0 0/1 0/0

# Compiler cache in the build folder
# The mutant copies point CCACHE_DIR back here, so their unchanged objects come from the test step.
CCACHE := $(shell command -v ccache)
OBJCACHE ?= $(if $(CCACHE),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR

# Cap the cache of the build folder, which make test fills to about 300 MB, below the 5 GB default of ccache
# A cache named by CCACHE_DIR keeps its own limit.
ifeq ($(CCACHE_DIR),$(abspath $(BUILD))/ccache)
export CCACHE_MAXSIZE ?= 1G
endif

# PRUNE_OBJECTS=1 removes the objects, archives and precompiled headers of a testbench once it has linked
# Only the executable and the generated sources are read after the link, and the objects stay in the compiler
# cache. CI sets it, because these files take about 300 MB of every top-level build.
PRUNE_OBJECTS ?=
prune = $(if $(filter 1,$(PRUNE_OBJECTS)),find $(1) -maxdepth 1 -type f \( -name '*.o' -o -name '*.a' \
	-o -name '*.gch' -o -name '*.d' \) -delete,true)

# Verilator front end and C++ compile
# Every testbench ends through the verdict package, whose DPI-C function counts the failed assertions.
# The generated files are compiled one by one, not concatenated with --output-groups. A fault of a mutation
# row changes one file of the top-level model, and the group holding it took seven times the file's compile
# time (24 s against 3.4 s of CPU at -O1 for M45), in every row that builds the top level.
TB_VERDICT := dv/common/otf_tb_verdict_pkg.sv dv/common/otf_tb_verdict.cpp
VFLAGS := --cc --exe --main --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	lint/verilator.vlt $(TB_VERDICT) $(VEXTRA)
COVERAGE_FLAGS := --coverage-line --coverage-user
OPT_FLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# Build the unit testbenches without optimization
# Each runs for seconds, so its compile costs far more than the time that -O1 would save, and the simulation
# is the same.
UNIT_OPT_FLAGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# Build the other shipped builds with the C++ of their model unoptimized
# Each runs at most three cases. At -O1 a build took about 390 s more CPU to compile, and its cases take about
# three times the CPU at -O0 (smoke 99 s against 32 s). The outputs and coverage counts are the same.
VARIANT_OPT_FLAGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Share the jobserver of a parallel make, or take NPROC jobs when run alone
COMPILE_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(NPROC))
COMPILE = $(MAKE) -s --no-print-directory $(COMPILE_JOBS) $(OPT_FLAGS)
COMPILE_UNIT = $(MAKE) -s --no-print-directory $(COMPILE_JOBS) $(UNIT_OPT_FLAGS)
COMPILE_VARIANT = $(MAKE) -s --no-print-directory $(COMPILE_JOBS) $(VARIANT_OPT_FLAGS)

UNITS := $(notdir $(wildcard dv/unit/*))

.PHONY: help lint elab test build-top verilate-top compile-top unit-tests top-tests mutants mutants-draw score score-vertex random sb-silent model sb-study formal coverage synth synth-top pnr pnr-report

help:
	@echo "targets: lint elab test unit-tests top-tests mutants mutants-draw score score-vertex random sb-silent model sb-study formal coverage synth synth-top pnr unit-<name>"
	@echo "units: $(UNITS)"

# Verilator -Wall and slang on every shipped build
lint:
	@mkdir -p $(BUILD)/lint
	@pids=""; for b in $(BUILDS); do \
		d0=$${b%/*}; rf=$${b#*/}; \
		echo "lint: verilator and slang FIT_D0=$$d0 HIT_DROP_REFIT=$$rf"; \
		{ $(VERILATOR) --lint-only -Wall lint/verilator.vlt -f rtl/otf.f -f rtl/checks.f --top-module otf_top \
			-GFIT_D0=$$d0 -GHIT_DROP_REFIT=$$rf && \
		  slang -q -f rtl/otf.f -f rtl/checks.f --top otf_top -G FIT_D0=$$d0 -G HIT_DROP_REFIT=$$rf; } \
			> $(BUILD)/lint/lint-$$d0$$rf.log 2>&1 & pids="$$pids $$!"; \
	done; \
	status=0; for p in $$pids; do wait $$p || status=1; done; \
	if [ $$status != 0 ]; then grep -h -v "^- V" $(BUILD)/lint/lint-*.log | head -40; exit 1; fi
	@echo "lint: clean"

# Port budgets of the unit constraint files, then Yosys reads the whole design and checks its structure
# Each Yosys run peaks at about 5 GB, so ELAB_JOBS can hold fewer of them at once.
ELAB_JOBS ?= 4
elab:
	@$(PYTHON) scripts/check_budgets.py
	@mkdir -p $(BUILD)/elab
	@pids=""; status=0; for b in $(BUILDS); do \
		d0=$${b%/*}; rf=$${b#*/}; \
		while [ "$$(jobs -rp | wc -l)" -ge $(ELAB_JOBS) ]; do wait -n || status=1; done; \
		echo "elab: yosys FIT_D0=$$d0 HIT_DROP_REFIT=$$rf"; \
		$(YOSYS) -q -l $(BUILD)/elab/yosys-$$d0$$rf.log -p "read_slang -f rtl/otf.f --top otf_top -D SYNTHESIS \
			-G FIT_D0=$$d0 -G HIT_DROP_REFIT=$$rf; script syn/elab.ys" > /dev/null 2>&1 & pids="$$pids $$!"; \
	done; \
	for p in $$pids; do wait $$p || status=1; done; \
	if [ $$status != 0 ]; then grep -h -i "error\|assert" $(BUILD)/elab/yosys-*.log | head -20; exit 1; fi
	@echo "elab: clean"

# Unit testbench: dv/unit/NAME/tb_NAME.sv with tb.f, RTL from rtl/NAME/NAME.f
build-unit-%:
	@mkdir -p $(BUILD)/unit-$*
	@if [ -f dv/unit/$*/gen_vectors.py ]; then \
		$(PYTHON) dv/unit/$*/gen_vectors.py $(CURDIR)/$(BUILD)/unit-$* || exit 1; fi
	@echo "unit-$*: compiling"
	@$(VERILATOR) $(VFLAGS) -f rtl/common/common.f $(foreach f,$(wildcard rtl/$*/$*.f),-f $(f)) \
		-f dv/unit/$*/tb.f --top-module tb_$* -Mdir $(BUILD)/unit-$*/obj > $(BUILD)/unit-$*/build.log 2>&1 \
		&& $(COMPILE_UNIT) -C $(BUILD)/unit-$*/obj -f Vtb_$*.mk >> $(BUILD)/unit-$*/build.log 2>&1 \
		&& $(call prune,$(BUILD)/unit-$*/obj) \
		|| { tail -40 $(BUILD)/unit-$*/build.log; exit 1; }

# SIM_ARGS adds plusargs to every simulation run, units and top-level cases (as +verilator+error+limit+100)
SIM_ARGS ?=
export SIM_ARGS

unit-%: build-unit-%
	@cd $(BUILD)/unit-$* && ./obj/Vtb_$* +verilator+rand+reset+2 +verilator+seed+1 $(UNIT_ARGS) $(SIM_ARGS) \
		| tee run.log
	@grep -q "^TEST PASSED" $(BUILD)/unit-$*/run.log

# Top-level testbench: the default build, or FIT_D0 and HIT_DROP_REFIT as two digits (build-top-01)
define verilate_top
	@mkdir -p $(1)
	@echo "$(notdir $(1)): compiling testbench"
	@$(VERILATOR) $(VFLAGS) $(2) -f rtl/otf.f -f rtl/checks.f -f dv/tb/tb.f --top-module tb_top -Mdir $(1)/obj
endef

build-top:
	$(call verilate_top,$(BUILD)/top,)
	@$(COMPILE) -C $(BUILD)/top/obj -f Vtb_top.mk
	@$(call prune,$(BUILD)/top/obj)

build-top-%:
	$(call verilate_top,$(BUILD)/top-$*,-GFIT_D0=$(shell echo $* | cut -c1) -GHIT_DROP_REFIT=$(shell echo $* | cut -c2))
	@$(COMPILE_VARIANT) -C $(BUILD)/top-$*/obj -f Vtb_top.mk
	@$(call prune,$(BUILD)/top-$*/obj)

# The default build in its two steps, for a mutation row that chooses how to compile from what Verilator wrote
# UNOPTIMIZED=1 compiles the model like the other shipped builds.
verilate-top:
	$(call verilate_top,$(BUILD)/top,)

compile-top:
	@$(if $(UNOPTIMIZED),$(COMPILE_VARIANT),$(COMPILE)) -C $(BUILD)/top/obj -f Vtb_top.mk
	@$(call prune,$(BUILD)/top/obj)

# Scheduler load phase with one in sixteen six-layer tracks refitted
unit-kfsched-refitload:
	@$(MAKE) --no-print-directory unit-kfsched BUILD=$(BUILD)/refitload UNIT_ARGS=+load_refit_per64=4

# Scheduler load phase with one in four six-layer tracks refitted, decided at the refit stage's timing
unit-kfsched-refitqueue:
	@$(MAKE) --no-print-directory unit-kfsched BUILD=$(BUILD)/refitqueue VEXTRA="$(VEXTRA) -GREFIT_LATENCY=143" \
		UNIT_ARGS="+load_refit_per64=16 +refit_queue"

# Refit stage of the four-parameter build
unit-refit-d0off:
	@OTF_FIT_D0=0 $(MAKE) --no-print-directory unit-refit BUILD=$(BUILD)/refit-d0off VEXTRA="$(VEXTRA) -GFIT_D0=0"

unit-tests:
	@bash scripts/run_tests.sh units

top-tests:
	@bash scripts/run_tests.sh top

# Everything CI runs as its test step, on builds that also collect coverage
test:
	@VEXTRA="$(VEXTRA) $(COVERAGE_FLAGS)" bash scripts/run_tests.sh all

# Mutation runs on the committed table, built like make test to reuse its cached objects
mutants:
	@VEXTRA="$(VEXTRA) $(COVERAGE_FLAGS)" $(PYTHON) scripts/mutants.py run

mutants-draw:
	$(PYTHON) scripts/mutants.py draw

# Targets of the requirements on generator events
score:
	@bash scripts/run_tests.sh score

score-vertex:
	@bash scripts/run_tests.sh score-vertex

random:
	@bash scripts/run_tests.sh random

# 200 events with a silent upper neighbour, each waiting for its sideband deadline
sb-silent:
	@bash scripts/run_tests.sh sb-silent

model:
	$(PYTHON) dv/model/test_model.py

# Beat-field differences of the two chips' copies of a track on 200 three-sector events, and the tolerances
sb-study:
	$(PYTHON) dv/model/sb_study.py --events 200

# Line, branch and cover-point coverage of the RTL over make test
coverage:
	@bash scripts/coverage.sh

# SymbiYosys proofs at reduced sizes
formal:
	@bash scripts/formal.sh

# Unit synthesis and slow-corner timing on ASAP7, outside CI
synth:
	@bash scripts/syn.sh synth all

# The whole block at full size, timed across every unit boundary
synth-top:
	@bash scripts/syn.sh synth otf_top

# Unit layout on ASAP7 with the sign-off checks, outside CI
# Units past the detailed router's memory on a 24 GB machine are laid out in parts (syn/units/otf_<unit>_<part>.mk),
# the scheduler at 64 entries and the vertex finder at 64 bins. The worker, the refit stage and geom are not laid out
# yet. Each unit is run even when an earlier one fails, and a routed unit that fails its checks goes through the hold
# ECO.
PNR_PARTS := otf_sideband_core otf_sideband_match_lo otf_sideband_match_hi \
	otf_kfsched_admit otf_kfsched_lane0 otf_kfsched_lane1 otf_kfsched_lane2 otf_kfsched_lane3 otf_kfsched_lane4 \
	otf_kfsched_lane5 otf_kfsched_out otf_pvfind_front otf_pvfind_peak otf_pvfind_vertex
PNR_UNITS := otf_select otf_cfg otf_egress otf_hitstore otf_ingress otf_scan otf_hough $(PNR_PARTS)
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
		bash scripts/syn.sh pnr $$unit || bash scripts/syn.sh eco $$unit || status=1; done; \
		bash scripts/pnr_report.sh $(PNR_UNITS) || status=1; exit $$status

# Table of the layouts already run
pnr-report:
	@bash scripts/pnr_report.sh $(PNR_UNITS)

# Unit netlists started from X in Icarus, after synth or pnr
.PHONY: gate
gate:
	@bash scripts/gate.sh all

# Top-level smoke case on a gate netlist of the reduced top, outside CI
.PHONY: gate-top
gate-top:
	@bash scripts/gate_top.sh
