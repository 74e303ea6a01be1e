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

# Run one top-level case and leave its status
run_top() {
  local name=$1 dir=$build/top/$1
  echo "top $name: running"
  rm -rf "$dir"
  {
    $python dv/model/make_case.py "$name" "$dir" &&
      (cd "$dir" && ../obj/Vtb_top +case=. +verilator+rand+reset+2 +verilator+seed+1 > tb.log 2>&1)
    status=$?
    tail -5 "$dir/tb.log" 2> /dev/null
    [ $status = 0 ] && grep -q "^TEST PASSED" "$dir/tb.log"
  } > "$logs/top-$name.log" 2>&1
  echo $? > "$logs/top-$name.status"
}

# Build the top-level testbench once
build_top() {
  echo "top: compiling testbench"
  mkdir -p $build/top
  verilator "${vflags[@]}" -f rtl/otf.f -f rtl/checks.f -f dv/tb/tb.f --top-module tb_top \
    -Mdir $build/top/obj > "$logs/top-build.log" 2>&1
  echo $? > "$logs/top-build.status"
}

entries() {
  grep -v '^#' "$list" | awk -v kind="$1" '$1 == kind { print $2 }'
}

export -f run_unit run_top
export build logs python

case $mode in
  case)
    run_top "$2"
    exit "$(cat "$logs/top-$2.status")"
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
