# Otoro-TF build and test entry points

SHELL := /bin/bash
NPROC := $(shell nproc)
BUILD := build
PYTHON ?= python3
VERILATOR ?= verilator

VFLAGS := --binary --assert --timing -j $(NPROC) -Wno-fatal \
	--x-assign unique --x-initial unique -O2

UNITS := $(notdir $(wildcard dv/unit/*))

.PHONY: help test unit-tests $(addprefix unit-,$(UNITS))

help:
	@echo "targets: lint test elab mutants unit-<name> ($(UNITS))"

# Unit testbench: dv/unit/NAME/tb_NAME.sv with tb.f, RTL from rtl/NAME/NAME.f
unit-%:
	@mkdir -p $(BUILD)/unit-$*
	@if [ -f dv/unit/$*/gen_vectors.py ]; then \
		$(PYTHON) dv/unit/$*/gen_vectors.py $(CURDIR)/$(BUILD)/unit-$* || exit 1; fi
	$(VERILATOR) $(VFLAGS) -f rtl/common/common.f $(foreach f,$(wildcard rtl/$*/$*.f),-f $(f)) \
		-f dv/unit/$*/tb.f --top-module tb_$* -Mdir $(BUILD)/unit-$*/obj > $(BUILD)/unit-$*/build.log 2>&1 \
		|| { tail -40 $(BUILD)/unit-$*/build.log; exit 1; }
	cd $(BUILD)/unit-$* && ./obj/Vtb_$* +verilator+rand+reset+2 +verilator+seed+1 | tee run.log
	@grep -q "^TEST PASSED" $(BUILD)/unit-$*/run.log
