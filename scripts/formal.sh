#!/usr/bin/env bash
# Formal proof runner

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/formal
limit=${FORMAL_TIMEOUT:-1800}

mkdir -p "$build"

# Check the tools first, because a missing tool is a failure
for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
    if ! command -v "$tool" > /dev/null; then
        echo "formal: $tool not found"
        echo "0 passed, 1 failed"
        exit 1
    fi
done

# Derive the two-slot package for the reduced egress proofs
# The slot count of egress follows the package, so the reduced size needs its own copy of the package.
mkdir -p "$build/slots2"
sed 's/localparam int unsigned NumSlots = 8;/localparam int unsigned NumSlots = 2;/' \
    "$root/rtl/common/otf_pkg.sv" > "$build/slots2/otf_pkg.sv"
if ! grep -q 'localparam int unsigned NumSlots = 2;' "$build/slots2/otf_pkg.sv"; then
    echo "formal: cannot derive the two-slot package"
    echo "0 passed, 1 failed"
    exit 1
fi

# Collect every task of every proof
runs=()
shopt -s nullglob
for file in "$root"/formal/*/*.sby; do
    unit=$(basename "$(dirname "$file")")
    name=$(basename "$file" .sby)
    tasks=$(cd "$(dirname "$file")" && sby --dumptasks "$name.sby" 2> /dev/null)
    if [ -z "$tasks" ]; then
        tasks=default
    fi
    for task in $tasks; do
        runs+=("$unit|$name|$task")
    done
done

if [ ${#runs[@]} -eq 0 ]; then
    echo "formal: no proofs found"
    echo "0 passed, 1 failed"
    exit 1
fi

# Start every task with its own time limit
echo "formal: starting ${#runs[@]} tasks, limit ${limit} s each"
pids=()
for run in "${runs[@]}"; do
    IFS='|' read -r unit name task <<< "$run"
    dir=$build/${name}_${task}
    rm -rf "$dir"
    if [ "$task" = default ]; then
        args=()
    else
        args=("$task")
    fi
    (cd "$root/formal/$unit" &&
        timeout "$limit" sby -f -d "$dir" "$name.sby" "${args[@]}" > "$build/${name}_${task}.log" 2>&1) &
    pids+=($!)
done

# Report every task in list order
passed=0
failed=0
for i in "${!runs[@]}"; do
    IFS='|' read -r unit name task <<< "${runs[$i]}"
    wait "${pids[$i]}"
    code=$?
    dir=$build/${name}_${task}
    if [ "$task" = default ]; then
        cfg=$(cd "$root/formal/$unit" && sby --dumpcfg "$name.sby" 2> /dev/null)
    else
        cfg=$(cd "$root/formal/$unit" && sby --dumpcfg "$name.sby" "$task" 2> /dev/null)
    fi
    mode=$(awk '$1 == "mode" { print $2; exit }' <<< "$cfg")
    depth=$(awk '$1 == "depth" { print $2; exit }' <<< "$cfg")
    expect=$(awk '$1 == "expect" { print $2; exit }' <<< "$cfg")
    status=$(cat "$dir/status" 2> /dev/null | awk '{ print $1 }')
    if [ "$code" -eq 124 ]; then
        status="TIMEOUT"
    fi
    case "$mode" in
        prove) what="k-induction depth ${depth:-20}" ;;
        cover) what="cover depth ${depth:-20}" ;;
        *) what="bmc depth ${depth:-20}" ;;
    esac
    # A reachability task expects its counterexample, which sby then reports with exit code 0
    if [ "$expect" = fail ]; then
        what="$what, trace expected"
    fi
    elapsed=$(grep -o 'Elapsed clock time \[H:MM:SS (secs)\]: [0-9:]* ([0-9]*)' "$build/${name}_${task}.log" |
        sed 's/.*(\([0-9]*\))/\1/' | tail -1)
    if [ "$code" -eq 0 ] && { [ "$status" = PASS ] || [ "$status" = FAIL ]; }; then
        passed=$((passed + 1))
        echo "PASS  $unit/$name $task ($what, ${elapsed:-?} s)"
    else
        failed=$((failed + 1))
        echo "FAIL  $unit/$name $task ($what, ${status:-no result})"
        grep -E 'failed assertion|unreached cover|ERROR' "$build/${name}_${task}.log" | sed 's/^/      /' | head -5
    fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
