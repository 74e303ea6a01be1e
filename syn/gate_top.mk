# Reduced top on ASAP7 for the gate-level test

UNIT = otf_top
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NICKNAME = otf_gate_top
export VERILOG_TOP_PARAMS = FIT_D0 0 HIT_DROP_REFIT 0 NUM_WORKERS 1 NUM_ENTRIES 64

# A 64-entry scheduler lane unrolls its age matrix in 4096 steps, above the slang default
export SYNTH_SLANG_ARGS = --unroll-limit=20000

# Resource sharing only saves area, and on the whole block its SAT runs took an hour per pass
export SYNTH_ARGS = -noabc -noshare
