#!/usr/bin/env bash
# Unit and top-level test runner
set -u
cd "$(dirname "$0")/.."

mode=${1:-all}
build=build
logs=$build/logs
list=dv/tests/ci.txt
known=dv/tests/known_failures.txt
python=${PYTHON:-python3}
vflags=(--binary --assert --timing -j "$(nproc)" -Wno-fatal --x-assign unique --x-initial unique -O2 lint/verilator.vlt)

mkdir -p "$logs"
passed=0
failed=0
unexpected=0

# Report one result against the known-issues list
record() {
  local name=$1 status=$2
  if [ "$status" = 0 ]; then
    passed=$((passed + 1))
    echo "PASS  $name"
  else
    failed=$((failed + 1))
    if grep -q "^$name " "$known" 2>/dev/null; then
      echo "FAIL  $name (known issue: $(grep "^$name " "$known" | cut -d' ' -f2-))"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL  $name (see $logs/$name.log)"
      tail -15 "$logs/$name.log" | sed 's/^/      /'
    fi
  fi
}

# Run one unit testbench
run_unit() {
  local unit=$1
  echo "unit $unit: running"
  make --no-print-directory "unit-$unit" > "$logs/unit-$unit.log" 2>&1
  record "unit-$unit" $?
}

# Build the top-level testbench once
build_top() {
  echo "top: compiling testbench"
  mkdir -p $build/top
  verilator "${vflags[@]}" -f rtl/otf.f -f rtl/checks.f -f dv/tb/tb.f --top-module tb_top \
    -Mdir $build/top/obj > "$logs/top-build.log" 2>&1
}

# Run one top-level case
run_top() {
  local name=$1 dir=$build/top/$1
  echo "top $name: running"
  rm -rf "$dir"
  {
    $python dv/model/make_case.py "$name" "$dir" &&
      (cd "$dir" && ../obj/Vtb_top +case=. +verilator+rand+reset+2 +verilator+seed+1 > tb.log 2>&1) &&
      grep -q "^TEST PASSED" "$dir/tb.log"
  } > "$logs/top-$name.log" 2>&1
  record "top-$name" $?
}

entries() {
  grep -v '^#' "$list" | awk -v kind="$1" '$1 == kind { print $2 }'
}

case $mode in
  units | all)
    for unit in $(entries unit); do run_unit "$unit"; done
    ;;&
  top | all)
    if build_top; then
      for name in $(entries top); do run_top "$name"; done
    else
      record top-build 1
    fi
    ;;
  score | random)
    build_top || { record top-build 1; exit 1; }
    for name in $(grep -v '^#' "$list" | awk -v kind="$mode" '$1 == kind { print $2 }'); do
      run_top "$name"
      [ "$mode" = score ] && $python dv/model/score.py "$build/top/$name"
    done
    ;;
esac

echo "$passed passed, $failed failed"
[ "$unexpected" = 0 ]
