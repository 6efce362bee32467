#!/usr/bin/env bash
# usage: run_pnr.sh <build dir> <unit>...
set -uo pipefail

build="$(realpath -m "${1:?build folder}")"
shift
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
if [ "$#" -eq 0 ]; then
  echo "pnr: no units given"
  exit 1
fi

# abc can hang when TMPDIR is a long path
export TMPDIR=/tmp
# flow threads, kept low because the flow shares the machine with other builds
export NUM_CORES="${NUM_CORES:-3}"

mkdir -p "$build"
status=0

for unit in "$@"; do
  flow=(make -C "$FLOW_HOME" --no-print-directory
    DESIGN_CONFIG="$root/syn/config.mk"
    DESIGN_NAME="$unit"
    WORK_HOME="$build")
  reports="$build/reports/asap7/$unit/base"
  summary="$reports/pnr_summary.txt"
  log="$build/$unit.pnr.log"
  rm -f "$summary"
  start=$(date +%s)

  if ! "${flow[@]}" finish >"$log" 2>&1; then
    tail -n 30 "$log"
    echo "pnr: $unit flow failed, log in $log"
    status=1
    continue
  fi
  if ! "${flow[@]}" run RUN_SCRIPT="$root/syn/report_layout.tcl" RUN_LOG_NAME_STEM=pnr_report \
    >"$build/$unit.report.log" 2>&1; then
    tail -n 30 "$build/$unit.report.log"
    echo "pnr: $unit layout report failed, log in $build/$unit.report.log"
    status=1
    continue
  fi
  echo "pnr: $unit flow and report took $(($(date +%s) - start)) s"

  # every figure must be present and a number
  value() {
    awk -v k="$1" '$1 == k && $2 ~ /^-?[0-9.]+$/ { print $2; found = 1 } END { exit !found }' "$summary"
  }
  for key in cells macros design_area utilization nets_routed nets_unrouted drc drc_log; do
    if ! figure="$(value "$key")"; then
      echo "pnr: $unit $key missing from $summary"
      status=1
      continue
    fi
    echo "pnr: $unit $key $figure"
    case "$key" in
      nets_unrouted | drc | drc_log)
        if [ "$figure" != 0 ]; then
          status=1
        fi
        ;;
    esac
  done
  for corner in WC BC; do
    for check in setup hold; do
      line="$(awk -v c="$corner" -v k="$check" \
        '$1 == c && $2 == k && $3 ~ /^-?[0-9.]+$/ && $4 ~ /^-?[0-9.]+$/ { print $3, $4 }' "$summary")"
      if [ -z "$line" ]; then
        echo "pnr: $unit $corner $check slack missing"
        status=1
        continue
      fi
      read -r slack tns <<<"$line"
      echo "pnr: $unit $corner worst $check slack $slack ps, total negative $tns ps"
      if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
        status=1
      fi
    done
  done
done

exit $status
