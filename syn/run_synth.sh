#!/usr/bin/env bash
# usage: run_synth.sh <design> <build dir> [file list]
set -euo pipefail

design="${1:?design name}"
build="$(realpath -m "${2:?build folder}")"
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"

# abc can hang when TMPDIR is a long path
export TMPDIR=/tmp

flow=(make -C "$FLOW_HOME" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$design"
  WORK_HOME="$build")
if [ -n "${3:-}" ]; then
  flow+=(CW_FILELIST="$(realpath "$3")")
fi

reports="$build/reports/asap7/$design/base"
summary="$reports/synth_slack.txt"
mkdir -p "$build"
rm -f "$summary"

"${flow[@]}" synth >"$build/$design.synth.log" 2>&1 || {
  tail -n 30 "$build/$design.synth.log"
  echo "synth: $design synthesis failed, log in $build/$design.synth.log"
  exit 1
}
"${flow[@]}" run RUN_SCRIPT="$root/syn/report_timing.tcl" RUN_LOG_NAME_STEM=synth_timing \
  >"$build/$design.timing.log" 2>&1 || {
  tail -n 30 "$build/$design.timing.log"
  echo "synth: $design timing report failed, log in $build/$design.timing.log"
  exit 1
}

if [ ! -s "$summary" ]; then
  echo "synth: $design has no timing summary, log in $build/$design.timing.log"
  exit 1
fi

grep -m1 "Chip area" "$reports/synth_stat.txt" 2>/dev/null || true
status=0

# port budgets of the laid-out units, read off the island's timing
budgets="$build/budgets"
if [ "$design" = cw_dcls_top ]; then
  rm -rf "$budgets"
  libs="$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: *//p')"
  units="$("${flow[@]}" print-CW_LAYOUT_UNITS | sed -n 's/^CW_LAYOUT_UNITS: *//p')"
  if [ -z "$libs" ] || [ -z "$units" ]; then
    echo "synth: $design slow corner libraries or laid-out units missing from the config"
    status=1
  elif ! CW_BUDGET_LIBS="$libs" CW_BUDGET_UNITS="$units" CW_BUDGET_RESULTS="$build/results/asap7/$design/base" \
    CW_BUDGET_DIR="$budgets" CW_ROOT="$root" DESIGN_NAME="$design" \
    sta -no_init -exit "$root/syn/budget.tcl" >"$build/$design.budget.log" 2>&1; then
    tail -n 30 "$build/$design.budget.log"
    echo "synth: $design port budgets failed, log in $build/$design.budget.log"
    status=1
  elif [ ! -s "$budgets/summary.txt" ]; then
    echo "synth: $design port budgets have no summary, log in $build/$design.budget.log"
    status=1
  else
    sed 's/^/synth: budget /' "$budgets/summary.txt"
    echo "synth: port budgets of $(wc -w <<<"$units") units in $budgets"
  fi
fi

# every line is a worst slack or the start and end of its path
unparsed="$(awk '!((NF == 3 && $2 ~ /^(port_)?(setup|hold)$/ && $3 ~ /^-?[0-9.]+$/) ||
  (NF == 4 && $2 ~ /^(port_)?(setup|hold)_path$/)) { print "synth: unparsed summary line: " $0 }' "$summary")"
if [ -n "$unparsed" ]; then
  echo "$unparsed"
  status=1
fi

# Setup fails the run. Hold is printed but not checked, because the clocks are ideal before clock
# tree synthesis. make pnr checks it on the routed design. The port figures are the worst paths
# that start or end at a port of the design.
for corner in WC BC; do
  for check in setup hold port_setup port_hold; do
    slack="$(awk -v c="$corner" -v k="$check" '$1 == c && $2 == k && NF == 3 { print $3 }' "$summary")"
    path="$(awk -v c="$corner" -v k="${check}_path" '$1 == c && $2 == k && NF == 4 { print $3, "to", $4 }' \
      "$summary")"
    if ! [[ "$slack" =~ ^-?[0-9.]+$ ]]; then
      echo "synth: $design $corner $check slack missing"
      status=1
      continue
    fi
    if [ -z "$path" ] || [ "$(wc -l <<<"$path")" != 1 ]; then
      echo "synth: $design $corner worst $check path missing"
      status=1
      continue
    fi
    label="${check/port_/port }"
    if [ "${check#port_}" = hold ]; then
      echo "synth: $design $corner worst $label slack $slack ps, $path (reported, not checked before placement)"
      continue
    fi
    echo "synth: $design $corner worst $label slack $slack ps, $path"
    if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
      status=1
    fi
  done
done
echo "synth: reports in $reports"
exit $status
