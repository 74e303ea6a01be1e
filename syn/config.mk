# Otoro-TF units on ASAP7

OTF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Unit named on the make command line (otf_select, otf_hough, ...)
UNIT ?= otf_select
UNIT_NAME := $(patsubst otf_%,%,$(UNIT))

export PLATFORM = asap7
export DESIGN_NICKNAME = $(UNIT)

# Sources from the design file lists
OTF_FILE_LISTS := $(addprefix $(OTF_ROOT)/,$(filter-out -f,$(shell cat $(OTF_ROOT)/rtl/otf.f)))
OTF_SOURCES := $(addprefix $(OTF_ROOT)/,$(filter-out -f,$(shell cat $(OTF_FILE_LISTS))))

# Each unit is built from its thin wrapper otf_syn_<name> in syn/wrappers, which
# gives it flat ports. The whole block has flat ports and needs no wrapper.
ifeq ($(UNIT_NAME),top)
export DESIGN_NAME = otf_top
export VERILOG_FILES = $(OTF_SOURCES)
else
export DESIGN_NAME = otf_syn_$(UNIT_NAME)
export VERILOG_FILES = $(OTF_SOURCES) $(OTF_ROOT)/syn/wrappers/$(DESIGN_NAME).sv
endif
export SDC_FILE = $(OTF_ROOT)/syn/sdc/$(UNIT).sdc

# The flow reads a copy of the unit file from its results folder, so the unit
# file finds the clock file through OTF_SDC_DIR
export OTF_SDC_DIR = $(OTF_ROOT)/syn/sdc

# The flow reads the clock period for ABC from SDC_FILE, and the unit files
# take it from the clock file they source
export ABC_CLOCK_PERIOD_IN_PS := $(shell sed -nE 's/^set\s+clk_period\s+(\S+).*/\1/p' \
  $(OTF_ROOT)/syn/sdc/otf_clock.sdc)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -DOTF_ASAP7_MACROS

# RAM macros behind otf_ram_1r1w and otf_ram_sp
OTF_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_128x64 fakeram_256x128
export ADDITIONAL_LEFS = $(foreach m,$(OTF_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(OTF_MACROS),$(LIB_DIR)/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for optimisation, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform adder cells are slower than the Kogge-Stone map at this clock
export ADDER_MAP_FILE :=

# Repair hold and setup past 0 ps before routing. The repairs after clock tree
# synthesis and global routing time wires from their estimates, and the routed
# and extracted wires of the earlier layouts took up to 33 ps of hold at BC
# from the inputs.
export HOLD_SLACK_MARGIN ?= 50
export SETUP_SLACK_MARGIN ?= 20

# Layout defaults, with the floorplan of each unit in its unit file
export CORE_UTILIZATION ?= 30
export MACRO_PLACE_HALO ?= 5 5

# Spread the cells to the flow's lower bound of the placement density plus a
# fifth of the space above it, instead of a fixed density at which the cells
# would crowd into part of the core, so that M2 keeps free tracks beside them
export PLACE_DENSITY_LB_ADDON ?= 0.20

# Keep a free site beside every cell in detailed placement, and two in global
# placement. ASAP7 pins are reached by short M2 stubs, and the stubs of pins in
# abutting cells otherwise end within the M2 end-of-line keep-out of each other.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT ?= 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 1

# Signals keep the platform's M2 to M7. M2 cannot be left out, because every
# cell pin is reached through it, and the earlier runs had no global routing
# overflow on any layer up to M7.
export MIN_ROUTING_LAYER = M2
export MAX_ROUTING_LAYER = M7

# Leave global routing half of M2 and 65 % of M3, so that the detailed router
# finds M2 free for the pin stubs and M3 for the vias above them. The other
# layers keep the platform's 0.25, at which the earlier runs had no overflow.
# This script replaces the platform's, which sets one value on every layer.
export FASTROUTE_TCL = $(OTF_ROOT)/syn/fastroute.tcl
export ROUTING_LAYER_ADJUSTMENT ?= 0.25
export OTF_LAYER_ADJUSTMENTS ?= M2 0.5 M3 0.35

# Ports on the die sides named by the unit files (OTF_PINS_LEFT and so on)
export IO_CONSTRAINTS = $(OTF_ROOT)/syn/pins.tcl

# Ask the router for a DRC report after every pass instead of every fifth, so
# that a run stopped by its time limit leaves the locations of its violations.
# Note that the first pass (iteration 0) still writes none. Setting
# DETAILED_ROUTE_ARGS replaces the flow's own arguments, so they are repeated
# here, each only when the flow would pass it.
export DETAILED_ROUTE_ARGS = $(strip -droute_end_iter $(DETAILED_ROUTE_END_ITERATION) \
  $(if $(dbProcessNode),-db_process_node $(dbProcessNode)) \
  $(if $(OR_SEED),-or_seed $(OR_SEED)) \
  $(if $(OR_K),-or_k $(OR_K)) \
  $(if $(VIA_IN_PIN_MIN_LAYER),-via_in_pin_bottom_layer $(VIA_IN_PIN_MIN_LAYER)) \
  $(if $(VIA_IN_PIN_MAX_LAYER),-via_in_pin_top_layer $(VIA_IN_PIN_MAX_LAYER)) \
  $(if $(filter 1,$(DISABLE_VIA_GEN)),-disable_via_gen) \
  $(if $(REPAIR_PDN_VIA_LAYER),-repair_pdn_vias $(REPAIR_PDN_VIA_LAYER)) \
  -verbose 1 -drc_report_iter_step 1)

# Unit settings
include $(OTF_ROOT)/syn/units/$(UNIT).mk

# Map the modules of a hierarchical netlist in parallel processes, because the
# flow maps them one at a time and the worker alone then takes hours. Each
# module is mapped with the flow's own ABC arguments.
ifeq ($(SYNTH_HIERARCHICAL),1)
export SYNTH_SCRIPT = $(OTF_ROOT)/syn/synth_parallel.tcl
export SYNTH_ABC_JOBS ?= 4
endif
