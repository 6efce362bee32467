#!/usr/bin/env bash
# usage: run.sh <build dir> <suite>...
# merges the data that each suite left in <build dir>/data/<suite> and reports the figures
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${1:?usage: run.sh <build dir> <suite>...}")
shift
data=$build/data
cd "$root"

if [ $# -eq 0 ]; then
  echo "coverage: no suite named"
  exit 1
fi

# every suite named must have left data, a suite that did not run is no pass
status=0
files=()
for suite in "$@"; do
  found=("$data/$suite"/*.dat)
  if [ ! -f "${found[0]}" ]; then
    echo "coverage: no data from $suite in $data/$suite"
    status=1
    continue
  fi
  echo "coverage: ${#found[@]} data files from $suite"
  files+=("${found[@]}")
done
if [ ${#files[@]} -eq 0 ]; then
  exit 1
fi

# merge over tests and builds, then the figures of the rtl files
if ! verilator_coverage --write "$build/merged.dat" "${files[@]}" >"$build/merge.log" 2>&1; then
  echo "coverage: merge failed, see $build/merge.log"
  exit 1
fi
python3 dv/coverage/report.py "$build/merged.dat" --missed "$build/missed.txt" || status=1
exit $status
