#!/usr/bin/env bash
# Unit and top-level test runner
set -u
cd "$(dirname "$0")/.."

mode=${1:-all}
build=${BUILD:-build}
logs=$build/logs
list=dv/tests/ci.txt
known=dv/tests/known_failures.txt
python=${PYTHON:-python3}
jobs=$(nproc)
vflags=(--binary --assert --timing -j "$jobs" -Wno-fatal --x-assign unique --x-initial unique lint/verilator.vlt
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")
read -r -a extra <<< "${VEXTRA:-}"
vflags+=("${extra[@]}")

mkdir -p "$logs"

# Run one unit testbench and leave its status
run_unit() {
  local unit=$1
  echo "unit $unit: running"
  make --no-print-directory "unit-$unit" > "$logs/unit-$unit.log" 2>&1
  echo $? > "$logs/unit-$unit.status"
}

# Folder and log name of a build: the default build, or FIT_D0/HIT_DROP_REFIT as two digits
top_dir() {
  if [ -n "$1" ]; then echo "$build/top-$1"; else echo "$build/top"; fi
}

top_log() {
  if [ -n "$1" ]; then echo "top-$1"; else echo "top"; fi
}

# Run one top-level case and leave its status
run_top() {
  local name=$1 variant=${2:-} dir log
  dir=$(top_dir "$variant")/$name
  log=$(top_log "$variant")-$name
  echo "$log: running"
  rm -rf "$dir"
  {
    if [ -n "$variant" ]; then
      export OTF_FIT_D0=${variant:0:1} HIT_DROP_REFIT=${variant:1:1}
    fi
    $python dv/model/make_case.py "$name" "$dir" &&
      (cd "$dir" && ../obj/Vtb_top +case=. +verilator+rand+reset+2 +verilator+seed+1 > tb.log 2>&1)
    status=$?
    tail -5 "$dir/tb.log" 2> /dev/null
    [ $status = 0 ] && grep -q "^TEST PASSED" "$dir/tb.log"
  } > "$logs/$log.log" 2>&1
  echo $? > "$logs/$log.status"
}

# Build the top-level testbench of one build
build_top() {
  local variant=${1:-} dir log params=()
  dir=$(top_dir "$variant")
  log=$(top_log "$variant")-build
  if [ -n "$variant" ]; then
    params=(-GFIT_D0="${variant:0:1}" -GHIT_DROP_REFIT="${variant:1:1}")
  fi
  echo "$log: compiling testbench"
  mkdir -p "$dir"
  verilator "${vflags[@]}" "${params[@]}" -f rtl/otf.f -f rtl/checks.f -f dv/tb/tb.f --top-module tb_top \
    -Mdir "$dir/obj" > "$logs/$log.log" 2>&1
  echo $? > "$logs/$log.status"
}

entries() {
  grep -v '^#' "$list" | awk -v kind="$1" '$1 == kind { print $2 }'
}

# Other shipped builds: build and case per line
variants() {
  grep -v '^#' "$list" | awk '$1 == "variant" { print $2, $3 }'
}

export -f run_unit run_top top_dir top_log
export build logs python

case $mode in
  case)
    run_top "$2" "${3:-}"
    exit "$(cat "$logs/$(top_log "${3:-}")-$2.status")"
    ;;
  unit1)
    run_unit "$2"
    exit "$(cat "$logs/unit-$2.status")"
    ;;
esac

names=()
rm -f "$logs"/*.status
if [ "$mode" = all ] || [ "$mode" = top ] || [ "$mode" = score ] || [ "$mode" = random ]; then
  build_top &
  top_pid=$!
fi
if [ "$mode" = all ] || [ "$mode" = units ]; then
  entries unit | xargs -P 4 -I{} bash -c 'run_unit {}'
  for unit in $(entries unit); do names+=("unit-$unit"); done
fi
if [ -n "${top_pid:-}" ]; then
  wait "$top_pid"
  names+=(top-build)
  kind=top
  [ "$mode" = score ] && kind=score
  [ "$mode" = random ] && kind=random
  if [ "$(cat "$logs/top-build.status")" = 0 ]; then
    entries "$kind" | xargs -P "$jobs" -I{} bash -c 'run_top {}'
    for name in $(entries "$kind"); do names+=("top-$name"); done
    if [ "$kind" = score ]; then
      for name in $(entries score); do $python dv/model/score.py "$build/top/$name"; done
    fi
  fi
fi

# Build each other shipped build once and run its cases
if [ "$mode" = all ] || [ "$mode" = top ]; then
  for variant in $(variants | awk '{ print $1 }' | sort -u); do
    build_top "$variant"
    names+=("top-$variant-build")
    if [ "$(cat "$logs/top-$variant-build.status")" = 0 ]; then
      variants | awk -v v="$variant" '$1 == v { print $2 }' | xargs -P "$jobs" -I{} bash -c "run_top {} $variant"
      for name in $(variants | awk -v v="$variant" '$1 == v { print $2 }'); do names+=("top-$variant-$name"); done
    fi
  done
fi

# Report every result against the known-issues list
passed=0
failed=0
unexpected=0
for name in "${names[@]}"; do
  status=$(cat "$logs/$name.status" 2> /dev/null || echo 1)
  if [ "$status" = 0 ]; then
    passed=$((passed + 1))
    echo "PASS  $name"
  else
    failed=$((failed + 1))
    if grep -q "^$name " "$known" 2> /dev/null; then
      echo "FAIL  $name (known issue: $(grep "^$name " "$known" | cut -d' ' -f2-))"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL  $name (log in $logs/$name.log)"
      tail -15 "$logs/$name.log" | sed 's/^/      /'
    fi
  fi
done

echo "$passed passed, $failed failed"
[ "$unexpected" = 0 ]
