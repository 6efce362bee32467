#!/usr/bin/env bash
# usage: run.sh <build dir>
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${1:-$root/build/coverage}")
jobs=${COVERAGE_JOBS:-4}
data=$build/data
cd "$root"
rm -rf "$data" "$build"/*.code
mkdir -p "$data"
start=$(date +%s)

# the top-level list on all but one job, the safety suite and then the split testbench on the last,
# each runner with its own coverage build
python3 dv/tb/run_tests.py --build-dir "$build/sim" --coverage "$data" --jobs $((jobs > 1 ? jobs - 1 : 1)) \
  >"$build/top.log" 2>&1 &
top=$!
(
  COVERAGE=$data bash dv/tb/safety/run.sh "$build/safety" >"$build/safety.log" 2>&1
  echo $? >"$build/safety.code"
  COVERAGE=$data bash dv/tb/split/run.sh "$build/split" >"$build/split.log" 2>&1
  echo $? >"$build/split.code"
) &
chain=$!
wait $top
echo $? >"$build/top.code"
wait $chain

status=0
for runner in top safety split; do
  code=$(cat "$build/$runner.code" 2>/dev/null || echo missing)
  echo "$runner: $(grep -c '^PASS' "$build/$runner.log") passed, $(ls "$data" | grep -c "^${runner}_") data files"
  grep -E '^(FAIL|KNOWN|FIXED)' "$build/$runner.log" | sed 's/^/  /'
  if [ "$code" != 0 ]; then
    echo "$runner: runner failed (exit $code), see $build/$runner.log"
    status=1
  fi
done

# merge over tests and builds, then the figures of the rtl files
if ! verilator_coverage --write "$build/merged.dat" "$data"/*.dat >"$build/merge.log" 2>&1; then
  echo "merge failed, see $build/merge.log"
  exit 1
fi
python3 dv/coverage/report.py "$build/merged.dat" --missed "$build/missed.txt" || status=1
echo "wall time: $(($(date +%s) - start)) s"
exit $status
