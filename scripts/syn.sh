#!/usr/bin/env bash
# Unit synthesis, timing and layout on ASAP7

set -euo pipefail

usage() {
  cat << EOF
usage: $0 synth <unit>|otf_top|all
       $0 time <unit>|otf_top
       $0 pnr <unit>
       $0 grt <unit>
       $0 ports <unit> [base|eco]
       $0 eco <unit>
Runs go to build/syn/<unit>. FLOW_HOME must point to the OpenROAD flow scripts.
NUM_COLS sizes the Hough array and the scan (default 8). Other sizes go to
build/syn/<unit>_<columns>, and "synth all" runs both 8 and 32 columns.
SYNTH_TIMEOUT, STA_TIMEOUT, PNR_TIMEOUT and ECO_TIMEOUT bound each step in
seconds (ECO_TIMEOUT each round of the hold ECO). The hold ECO of a routed unit
writes the flow variant "eco" beside the layout's own results, with
ECO_HOLD_MARGIN ps of hold margin (default 10), up to ECO_PASSES repair passes
a round (default 2) and up to ECO_ROUNDS rounds (default 3).
EOF
  exit 2
}

ROOT=$(cd "$(dirname "$0")/.." && pwd)
UNITS="otf_cfg otf_egress otf_sideband otf_pvfind otf_select otf_hitstore otf_ingress otf_scan otf_hough otf_geom otf_kfsched otf_kfupd otf_refit"
SIZED_UNITS="otf_scan otf_hough"
LAYOUT_COLS=8
FULL_COLS=32
NUM_COLS=${NUM_COLS:-$LAYOUT_COLS}
SYNTH_TIMEOUT=${SYNTH_TIMEOUT:-3600}
STA_TIMEOUT=${STA_TIMEOUT:-3600}
PNR_TIMEOUT=${PNR_TIMEOUT:-14400}
ECO_TIMEOUT=${ECO_TIMEOUT:-7200}
ECO_HOLD_MARGIN=${ECO_HOLD_MARGIN:-10}
ECO_ROUNDS=${ECO_ROUNDS:-3}
ECO_PASSES=${ECO_PASSES:-2}
VARIANT=base

export TMPDIR=/tmp

fail() {
  echo "syn: FAIL $*"
  exit 1
}

# Check the command before the flow
case "${1:-}" in
  synth | time | pnr | grt | ports | eco) ;;
  *) usage ;;
esac
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$FLOW_HOME/Makefile" ] || fail "no flow Makefile in FLOW_HOME"

# Run one flow target for one unit
flow() {
  local unit=$1 target=$2 limit=$3
  unit_dirs "$unit"
  timeout "$limit" make -C "$FLOW_HOME" DESIGN_CONFIG="$ROOT/syn/config.mk" UNIT="$unit" \
    NUM_COLS="$NUM_COLS" WORK_HOME="$WORK" "$target"
}

# Units with a column count
sized() {
  case " $SIZED_UNITS " in
    *" $1 "*) return 0 ;;
    *) return 1 ;;
  esac
}

# Run name and paths under the flow's work folder
unit_dirs() {
  local unit=$1
  RUN=$unit
  if sized "$unit"; then
    [ "$NUM_COLS" = "$LAYOUT_COLS" ] || RUN=${unit}_$NUM_COLS
  fi
  WORK=$ROOT/build/syn/$RUN
  RESULTS=$WORK/results/asap7/$unit/$VARIANT
  REPORTS=$WORK/reports/asap7/$unit/$VARIANT
  LOGS=$WORK/logs/asap7/$unit/$VARIANT
}

# Synthesize one unit and time its netlist
synth_unit() {
  local unit=$1
  unit_dirs "$unit"
  mkdir -p "$WORK"
  echo "syn: synthesizing $RUN"
  flow "$unit" synth "$SYNTH_TIMEOUT" > "$WORK/synth.log" 2>&1 \
    || fail "$unit synthesis (see $WORK/synth.log)"

  time_unit "$unit"
}

# Run one timing script of syn/ on the results of a run, after unit_dirs
run_sta() {
  local unit=$1 script=$2 report=$3 log=$4
  UNIT="$unit" RESULTS_DIR="$RESULTS" REPORT="$report" \
    timeout "$STA_TIMEOUT" make -C "$FLOW_HOME" DESIGN_CONFIG="$ROOT/syn/config.mk" UNIT="$unit" \
    NUM_COLS="$NUM_COLS" WORK_HOME="$WORK" FLOW_VARIANT="$VARIANT" \
    run RUN_SCRIPT="$ROOT/syn/$script" > "$log" 2>&1
}

# Time the netlist of a finished synthesis run at the slow corner
time_unit() {
  local unit=$1
  unit_dirs "$unit"
  [ -f "$RESULTS/1_synth.odb" ] || fail "$RUN has no synthesized netlist in $RESULTS"
  echo "syn: timing $RUN at the slow corner"
  run_sta "$unit" sta_synth.tcl "$WORK/timing.rpt" "$WORK/sta.log" || fail "$RUN timing (see $WORK/sta.log)"

  summarize "$unit"
}

# One line of results per unit
summarize() {
  local unit=$1 cells area macros slack in_slack out_slack
  unit_dirs "$unit"
  cells=$(awk '/ cells$/ {n = $1} END {print n}' "$REPORTS/synth_stat.txt")
  area=$(awk '/Chip area for (top )?module/ {a = $NF} END {print a}' "$REPORTS/synth_stat.txt")
  macros=$(awk '/^===/ {n = 0} {for (i = 2; i <= NF; i++) if ($i ~ /^fake/) n += $1} END {print n + 0}' "$REPORTS/synth_stat.txt")
  slack=$(awk '/^worst setup slack/ {print $NF}' "$WORK/timing.rpt")
  in_slack=$(awk '/^worst input-side slack/ {print $NF}' "$WORK/timing.rpt")
  out_slack=$(awk '/^worst output-side slack/ {print $NF}' "$WORK/timing.rpt")
  [ -n "$slack" ] || fail "$RUN has no slack in its timing report"
  [ -n "$in_slack" ] && [ -n "$out_slack" ] || fail "$RUN has no port-side slack in its timing report"
  echo "syn: $RUN cells $cells macros $macros area ${area} um2 worst setup slack ${slack} ps" \
    "(input side ${in_slack}, output side ${out_slack})"
  echo "$RUN $cells $macros $area $slack $in_slack $out_slack" > "$WORK/summary.txt"
}

# Full flow to a routed block, then the sign-off checks
pnr_unit() {
  local unit=$1
  unit_dirs "$unit"
  local start
  mkdir -p "$WORK"
  start=$(date +%s)
  echo "syn: place and route of $unit with ${NUM_CORES:-$(nproc)} threads, limit ${PNR_TIMEOUT} s"
  flow "$unit" finish "$PNR_TIMEOUT" > "$WORK/pnr.log" 2>&1 \
    || fail "$unit place and route after $(( $(date +%s) - start )) s (see $WORK/pnr.log)"
  echo "syn: $unit routed and finished after $(( $(date +%s) - start )) s"

  signoff_unit "$unit" signoff || fail "$unit checks (see $WORK/signoff.rpt)"
  echo "syn: PASS $unit routed with no violation"
}

# Placement, clock tree and global routing only, for the slow-corner setup
# slack the flow estimates before the detailed router
grt_unit() {
  local unit=$1 slack
  unit_dirs "$unit"
  mkdir -p "$WORK"
  echo "syn: placement and global routing of $RUN with ${NUM_CORES:-$(nproc)} threads"
  flow "$unit" grt "$PNR_TIMEOUT" > "$WORK/grt.log" 2>&1 \
    || fail "$unit global routing (see $WORK/grt.log)"
  slack=$(awk '/^worst slack max/ {print $NF}' "$REPORTS/5_global_route.rpt")
  [ -n "$slack" ] || fail "$RUN has no worst slack in $REPORTS/5_global_route.rpt"
  echo "syn: $RUN after global routing, WC setup worst slack $slack ps"
}

# Sign-off checks of the routed database of a run, after unit_dirs, which
# return non-zero when the report does not pass
signoff_unit() {
  local unit=$1 name=$2
  echo "syn: checking $unit ($name.rpt)"
  rm -f "$WORK/$name.rpt"
  UNIT="$unit" REPORT="$WORK/$name.rpt" \
    timeout 1800 make -C "$FLOW_HOME" DESIGN_CONFIG="$ROOT/syn/config.mk" UNIT="$unit" \
    WORK_HOME="$WORK" FLOW_VARIANT="$VARIANT" run RUN_SCRIPT="$ROOT/syn/signoff.tcl" \
    > "$WORK/$name.log" 2>&1 || fail "$unit checks (see $WORK/$name.log)"
  grep -q "^signoff: PASS" "$WORK/$name.rpt"
}

# Hold slack of every corner in a sign-off report, as "WC <ps> BC <ps>"
signoff_holds() {
  local report=$1 corner slack holds=""
  for corner in WC BC; do
    slack=$(awk -v c="$corner" '$1 == c && $2 == "hold" && $3 == "worst" {print $NF}' "$report")
    [ -n "$slack" ] || return 1
    holds="$holds $corner $slack"
  done
  echo "${holds# }"
}

# Hold repair of a routed unit on extracted parasitics, rerouting only the
# nets it changes, into the flow variant eco. Each round repairs and routes
# once and is then checked by the sign-off itself, until the sign-off passes
# or ECO_ROUNDS rounds have run.
eco_unit() {
  local unit=$1 base_results base_logs start round holds input_results input_logs previous
  unit_dirs "$unit"
  [ -f "$RESULTS/6_final.odb" ] || fail "$RUN has no routed database in $RESULTS"
  base_results=$RESULTS
  base_logs=$LOGS
  start=$(date +%s)

  # Time the input as the sign-off does
  signoff_unit "$unit" eco_signoff_round0 || true
  holds=$(signoff_holds "$WORK/eco_signoff_round0.rpt") ||
    fail "$unit sign-off of the input has no hold slacks (see $WORK/eco_signoff_round0.rpt)"
  echo "syn: $unit round 0 sign-off hold $holds ps"

  VARIANT=eco
  unit_dirs "$unit"
  rm -rf "$RESULTS" "$LOGS" "$REPORTS"
  mkdir -p "$RESULTS" "$LOGS" "$REPORTS"
  input_results=$base_results
  input_logs=$base_logs
  echo "syn: hold ECO of $RUN with ${NUM_CORES:-$(nproc)} threads, $ECO_HOLD_MARGIN ps of margin," \
    "at most $ECO_ROUNDS rounds of $ECO_PASSES repair passes, limit $ECO_TIMEOUT s a round"
  for round in $(seq 1 "$ECO_ROUNDS"); do
    # Keep the previous round's result as the input of this one
    if [ "$round" -gt 1 ]; then
      previous=$RESULTS/round$((round - 1))
      mkdir -p "$previous"
      mv "$RESULTS/6_final.odb" "$RESULTS/6_final.sdc" "$RESULTS/6_final.v" "$LOGS/5_2_route.json" "$previous/"
      input_results=$previous
      input_logs=$previous
    fi

    OTF_ECO_BASE="$input_results" OTF_ECO_BASE_LOGS="$input_logs" OTF_ECO_ROUND="$round" \
      OTF_ECO_SIGNOFF_HOLD="$holds" OTF_ECO_HOLD_MARGIN="$ECO_HOLD_MARGIN" OTF_ECO_PASSES="$ECO_PASSES" \
      timeout "$ECO_TIMEOUT" make -C "$FLOW_HOME" DESIGN_CONFIG="$ROOT/syn/config.mk" UNIT="$unit" \
      NUM_COLS="$NUM_COLS" WORK_HOME="$WORK" FLOW_VARIANT=eco OR_ARGS="-metrics $LOGS/5_2_route.json" \
      run RUN_SCRIPT="$ROOT/syn/eco_hold.tcl" > "$WORK/eco_round$round.log" 2>&1 \
      || fail "$unit hold ECO round $round after $(( $(date +%s) - start )) s (see $WORK/eco_round$round.log)"
    [ -f "$RESULTS/6_final.odb" ] || fail "$unit hold ECO round $round wrote no database"
    grep -E "^eco: round $round (extracted|pass [0-9]+ global|routed|changed|router|hold)" \
      "$WORK/eco_round$round.log" | sed 's/^eco:/syn:/' ||
      fail "$unit hold ECO round $round left no summary (see $WORK/eco_round$round.log)"

    # Check the round with the sign-off
    if signoff_unit "$unit" eco_signoff; then
      echo "syn: $unit round $round sign-off PASS"
      break
    fi
    holds=$(signoff_holds "$WORK/eco_signoff.rpt") ||
      fail "$unit sign-off of round $round has no hold slacks (see $WORK/eco_signoff.rpt)"
    echo "syn: $unit round $round sign-off hold $holds ps"
    if ! awk -v h="$holds" 'BEGIN {n = split(h, f, " "); for (i = 2; i <= n; i += 2) if (f[i] < 0) exit 1}'; then
      continue
    fi
    fail "$unit round $round meets hold but fails another sign-off check (see $WORK/eco_signoff.rpt)"
  done
  echo "syn: $unit hold ECO written after $(( $(date +%s) - start )) s"

  local result=PASS
  grep -q "^signoff: PASS" "$WORK/eco_signoff.rpt" || result=FAIL
  port_check "$unit" eco_ports || result=FAIL
  [ "$result" = PASS ] || fail "$unit after the hold ECO (see $WORK/eco_signoff.rpt and $WORK/eco_ports.rpt)"
  echo "syn: PASS $unit after the hold ECO"
}

# Port timing of the routed database of a run at every corner, after
# unit_dirs, which returns non-zero when the report does not pass
port_check() {
  local unit=$1 name=$2
  echo "syn: timing the ports of $RUN ($VARIANT) at every corner"
  rm -f "$WORK/$name.rpt"
  run_sta "$unit" port_timing.tcl "$WORK/$name.rpt" "$WORK/$name.log" ||
    fail "$RUN port timing (see $WORK/$name.log)"
  grep -q "^ports: PASS" "$WORK/$name.rpt"
}

# Time a routed unit against its current unit file, side by side
ports_unit() {
  local unit=$1 name=ports
  [ "$VARIANT" = base ] || name=${VARIANT}_ports
  unit_dirs "$unit"
  [ -f "$RESULTS/6_final.odb" ] || fail "$RUN has no routed database in $RESULTS"
  port_check "$unit" "$name" || fail "$RUN port timing (see $WORK/$name.rpt)"
  echo "syn: PASS $RUN meets setup and hold at every corner"
}

case "${1:-}" in
  synth)
    [ -n "${2:-}" ] || fail "no unit given"
    if [ "$2" = all ]; then
      for unit in $UNITS; do
        if sized "$unit"; then
          NUM_COLS=$LAYOUT_COLS synth_unit "$unit"
          NUM_COLS=$FULL_COLS synth_unit "$unit"
        else
          synth_unit "$unit"
        fi
      done
    else
      synth_unit "$2"
    fi
    ;;
  time)
    [ -n "${2:-}" ] || fail "no unit given"
    time_unit "$2"
    ;;
  pnr)
    [ -n "${2:-}" ] || fail "no unit given"
    pnr_unit "$2"
    ;;
  grt)
    [ -n "${2:-}" ] || fail "no unit given"
    grt_unit "$2"
    ;;
  ports)
    [ -n "${2:-}" ] || fail "no unit given"
    case "${3:-base}" in
      base) ;;
      eco) VARIANT=eco ;;
      *) usage ;;
    esac
    ports_unit "$2"
    ;;
  eco)
    [ -n "${2:-}" ] || fail "no unit given"
    eco_unit "$2"
    ;;
esac
