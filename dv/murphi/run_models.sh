#!/bin/bash
set -u

build=${1:-build/murphi}
source_dir=$(cd "$(dirname "$0")" && pwd)
time_limit=300

for tool in rumur cc timeout; do
    if ! command -v "$tool" > /dev/null; then
        echo "run_models: $tool not found" >&2
        exit 1
    fi
done
mkdir -p "$build" || exit 1

status=0
for model in recovery_msg recovery_pipe; do
    log=$build/$model.log
    if ! rumur --deadlock-detection stuck --output "$build/$model.c" \
            "$source_dir/$model.m" \
        || ! cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread; then
        echo "$model: FAIL (does not build)"
        status=1
        continue
    fi

    start=$(date +%s)
    timeout "$time_limit" "$build/$model" > "$log" 2>&1
    result=$?
    seconds=$(( $(date +%s) - start ))
    summary=$(grep -E 'states, .* rules fired' "$log" | tail -n 1 \
        | sed -e 's/^[[:space:]]*//' -e 's/ in [0-9]*s\.$//')

    # the verifier exits 0 only when it explored every state without an error
    if [ "$result" -eq 0 ] && grep -q 'No error found' "$log"; then
        echo "$model: pass, $summary, ${seconds} s"
    elif [ "$result" -eq 124 ]; then
        echo "$model: FAIL (stopped after $time_limit s)"
        status=1
    else
        echo "$model: FAIL, see $log"
        grep -A 2 'error trace for' "$log" | tail -n 1
        status=1
    fi
done
exit $status
