#!/usr/bin/env bash
# Top-level test on a gate netlist

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
BUILD=${BUILD_GATE_TOP:-$ROOT/build-gatetop}
CASE=${GATE_TOP_CASE:-smoke}
JOBS=${NPROC:-2}
MEMORY_KB=${GATE_TOP_MEMORY_KB:-12000000}
NETLIST=$BUILD/netlist/otf_top_netlist.v

# Reduced build, which must give the track words of the shipped four-parameter build
FIT_D0=0
HIT_DROP_REFIT=0
NUM_WORKERS=1
NUM_ENTRIES=64

export TMPDIR=/tmp

fail() {
  echo "gate-top: FAIL $*"
  exit 1
}

usage() {
  echo "usage: $0 [all|synth|sim]"
  exit 2
}

# Run one step under the memory limit and keep its time and peak memory
measure() {
  local name=$1
  shift
  (
    ulimit -v "$MEMORY_KB"
    /usr/bin/time -o "$BUILD/$name.time" -f "%e %M" "$@"
  )
}

report() {
  local name=$1 seconds kilobytes
  read -r seconds kilobytes < "$BUILD/$name.time"
  echo "gate-top: $name took ${seconds} s, peak memory $((kilobytes / 1024)) MB"
}

# Synthesize the reduced top to generic gates
synthesize() {
  local log=$BUILD/netlist/yosys.log
  mkdir -p "$BUILD/netlist"
  rm -f "$NETLIST"
  echo "gate-top: synthesizing otf_top (FIT_D0=$FIT_D0 HIT_DROP_REFIT=$HIT_DROP_REFIT" \
    "NUM_WORKERS=$NUM_WORKERS NUM_ENTRIES=$NUM_ENTRIES)"

  # The age matrix of a 64-entry scheduler lane unrolls to 4096 steps, just above the slang default.
  (cd "$ROOT" && measure synthesis yosys -q -l "$log" -p " \
    read_verilog -sv -lib syn/models/fakeram7_128x64.sv syn/models/fakeram_256x128.sv; \
    read_verilog -sv -lib syn/models/fakeregfile_128x64.sv syn/models/fakeregfile_32x46.sv; \
    read_verilog -sv -lib syn/models/fakeregfile_64x64.sv; \
    read_slang -f rtl/otf.f --top otf_top -D OTF_ASAP7_MACROS --keep-hierarchy --compat=vcs \
      --ignore-assertions --unroll-limit=20000 -G FIT_D0=$FIT_D0 -G HIT_DROP_REFIT=$HIT_DROP_REFIT \
      -G NUM_WORKERS=$NUM_WORKERS -G NUM_ENTRIES=$NUM_ENTRIES; \
    script syn/gate_top.ys; \
    write_verilog -noattr $NETLIST" > /dev/null) ||
    fail "synthesis (see $log)"

  [ -s "$NETLIST" ] || fail "synthesis left no netlist"
  report synthesis
  awk '/=== design hierarchy ===/ {top = 1} top && / cells$/ {print "gate-top: " $1 " cells"; exit}' "$log"
}

# Write the vectors of the case from the model
prepare() {
  local dir=$BUILD/top/$CASE
  rm -rf "$dir"
  mkdir -p "$BUILD/top"
  echo "gate-top: writing case $CASE from the model"
  OTF_FIT_D0=$FIT_D0 HIT_DROP_REFIT=$HIT_DROP_REFIT python3 "$ROOT/dv/model/make_case.py" "$CASE" "$dir" \
    > "$BUILD/top/$CASE.log" 2>&1 || fail "case $CASE (see $BUILD/top/$CASE.log)"
  python3 "$ROOT/dv/gate/gate_top_build.py" "$dir" "$NUM_WORKERS" || fail "BUILD register of case $CASE"
}

# Compile the top-level testbench around the netlist
compile() {
  local obj=$BUILD/top/obj model
  local models=()
  for model in "$ROOT"/syn/models/fake*.sv; do
    models+=("$model")
  done
  [ ${#models[@]} = 5 ] || fail "syn/models does not hold the five macro models"

  # Reuse the Verilator output when no input is newer, because verilating the netlist takes about 25 minutes
  if [ -f "$obj/Vtb_top.mk" ] && [ -z "$(find "$NETLIST" "$ROOT/dv/tb" "$ROOT/dv/common" "$ROOT/dv/gate" \
    "$ROOT/syn/models" "$ROOT/rtl/common/otf_pkg.sv" -newer "$obj/Vtb_top.mk" -type f)" ]; then
    echo "gate-top: Verilator output is up to date"
  else
    echo "gate-top: verilating testbench and netlist"
    rm -rf "$obj"
    (cd "$ROOT" && measure verilator verilator --cc --exe --main --timing -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -GFIT_D0=$FIT_D0 -GHIT_DROP_REFIT=$HIT_DROP_REFIT \
      --top-module tb_top -Mdir "$obj" rtl/common/otf_pkg.sv dv/common/otf_tb_verdict_pkg.sv \
      dv/common/otf_tb_verdict.cpp dv/tb/tb_top_pkg.sv "${models[@]}" "$NETLIST" \
      dv/gate/otf_gate_top.sv dv/tb/tb_top.sv > "$BUILD/top/build.log" 2>&1) ||
      fail "verilator (see $BUILD/top/build.log)"
    report verilator
  fi

  echo "gate-top: compiling the model on $JOBS jobs"
  measure compile make -s -j "$JOBS" -C "$obj" -f Vtb_top.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
    >> "$BUILD/top/build.log" 2>&1 || fail "C++ compile (see $BUILD/top/build.log)"
  report compile
}

# Run the case and compare every output word with the model
simulate() {
  local dir=$BUILD/top/$CASE status=0 seconds cycles
  echo "gate-top: simulating case $CASE"
  (cd "$dir" && measure simulation ../obj/Vtb_top +case=. +verilator+rand+reset+2 +verilator+seed+1) |
    tee "$dir/tb.log" || status=1
  report simulation
  read -r seconds _ < "$BUILD/simulation.time"
  cycles=$(awk '/^\[[0-9]+\] beats / {gsub(/[][]/, "", $1); n = $1} END {print n + 0}' "$dir/tb.log")
  echo "gate-top: $cycles cycles, $(awk -v c="$cycles" -v s="$seconds" 'BEGIN {printf "%.0f", c / (s > 0 ? s : 1)}') cycles per second"
  [ $status = 0 ] && grep -q "^TEST PASSED" "$dir/tb.log" || fail "case $CASE on the netlist"
  echo "gate-top: PASS case $CASE on the gate netlist"
}

# Tools and sources the run depends on
for tool in yosys verilator python3 make /usr/bin/time; do
  command -v "$tool" > /dev/null || fail "$tool is not available"
done
for file in syn/gate_top.ys dv/gate/otf_gate_top.sv dv/gate/gate_top_build.py dv/tb/tb_top.sv \
  dv/common/otf_tb_verdict_pkg.sv dv/common/otf_tb_verdict.cpp rtl/common/otf_pkg.sv rtl/otf.f; do
  [ -f "$ROOT/$file" ] || fail "$file is missing"
done
mkdir -p "$BUILD"

case "${1:-all}" in
  all)
    synthesize
    prepare
    compile
    simulate
    ;;
  synth) synthesize ;;
  sim)
    [ -s "$NETLIST" ] || fail "no netlist at $NETLIST (run $0 synth first)"
    prepare
    compile
    simulate
    ;;
  *) usage ;;
esac
