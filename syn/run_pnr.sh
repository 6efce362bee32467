#!/usr/bin/env bash
# usage: run_pnr.sh <build dir> <unit>...
# CW_BUDGET_DIR names the port budgets that the island synthesis wrote, by default synth/budgets
# beside the build folder. PNR_JOBS units are laid out at once, each with NUM_CORES flow threads.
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

# Most flow steps run on one thread, so several units side by side use the
# machine better than one unit with every thread.
nproc="$(nproc 2>/dev/null || echo 2)"
export NUM_CORES="${NUM_CORES:-2}"
# A detailed route of a large unit takes 6 to 8 GB, so by default no more
# units run at once than the machine's memory holds at PNR_MEMORY_GB each, and
# a unit starts only while that much is free or when it would run alone.
memory_min="${PNR_MEMORY_GB:-7}"
memory_total="$(awk '$1 == "MemTotal:" { print int($2 / 1048576) }' /proc/meminfo)"
jobs_default=$(((nproc + NUM_CORES - 1) / NUM_CORES))
if [ "$((memory_total / memory_min))" -lt "$jobs_default" ]; then
  jobs_default=$((memory_total / memory_min))
fi
if [ "$jobs_default" -lt 1 ]; then
  jobs_default=1
fi
jobs_max="${PNR_JOBS:-$jobs_default}"
if ! [[ "$jobs_max" =~ ^[1-9][0-9]*$ ]]; then
  echo "pnr: PNR_JOBS must be a positive number"
  exit 1
fi

budgets="${CW_BUDGET_DIR:-$(dirname "$build")/synth/budgets}"

mkdir -p "$build/status"

# elapsed time and peak memory of each step from the flow's own table
steps() {
  awk -v u="$1" '/^Log +Elapsed/ { on = 1; next }
    on && NF >= 3 && $2 ~ /^[0-9]+$/ && $3 ~ /^[0-9]+$/ { print "pnr: " u " step " $1 " " $2 " s " $3 " MB" }' "$2"
}

# usage: layout <design> <results name> <config> <flow target>...
# The design name goes through the environment, because the flow hands its
# command line on to the layout of every block.
layout() {
  local unit="$1" nickname="$2" config="$3"
  shift 3
  local flow=(env DESIGN_NAME="$unit" make -C "$FLOW_HOME" --no-print-directory
    DESIGN_CONFIG="$config" WORK_HOME="$build")
  local summary="$build/reports/asap7/$nickname/base/pnr_summary.txt"
  local log="$build/$nickname.pnr.log"
  local start
  start=$(date +%s)
  rm -f "$summary"

  if ! "${flow[@]}" "$@" >"$log" 2>&1; then
    tail -n 30 "$log"
    "${flow[@]}" elapsed >"$build/$nickname.elapsed.log" 2>&1
    steps "$nickname" "$build/$nickname.elapsed.log"
    echo "pnr: $nickname flow failed, log in $log"
    return 1
  fi
  "${flow[@]}" elapsed >"$build/$nickname.elapsed.log" 2>&1
  steps "$nickname" "$build/$nickname.elapsed.log"
  if ! "${flow[@]}" run RUN_SCRIPT="$root/syn/report_layout.tcl" RUN_LOG_NAME_STEM=pnr_report \
    >"$build/$nickname.report.log" 2>&1; then
    tail -n 30 "$build/$nickname.report.log"
    echo "pnr: $nickname layout report failed, log in $build/$nickname.report.log"
    return 1
  fi
  echo "pnr: $nickname flow and report took $(($(date +%s) - start)) s"

  local result=0 key figure line slack tns path distance distance_min

  # every figure must be present and a number
  value() {
    awk -v k="$1" '$1 == k && $2 ~ /^-?[0-9.]+$/ { print $2; found = 1 } END { exit !found }' "$summary"
  }
  for key in cells macros design_area utilization nets_routed nets_unrouted drc drc_log; do
    if ! figure="$(value "$key")"; then
      echo "pnr: $nickname $key missing from $summary"
      result=1
      continue
    fi
    echo "pnr: $nickname $key $figure"
    case "$key" in
      nets_unrouted | drc | drc_log)
        if [ "$figure" != 0 ]; then
          result=1
        fi
        ;;
    esac
  done

  if [ "$unit" = cw_dcls_top ]; then
    read -r distance distance_min < <(awk '$1 == "core_distance" && NF == 3 { print $2, $3 }' "$summary")
    if [ -z "${distance:-}" ]; then
      echo "pnr: $nickname core distance missing"
      result=1
    else
      echo "pnr: $nickname core distance $distance um, minimum $distance_min um"
      if awk -v d="$distance" -v m="$distance_min" 'BEGIN { exit !(d < m) }'; then
        result=1
      fi
    fi
  fi

  for corner in WC BC; do
    for check in setup hold; do
      line="$(awk -v c="$corner" -v k="$check" \
        '$1 == c && $2 == k && $3 ~ /^-?[0-9.]+$/ && $4 ~ /^-?[0-9.]+$/ { print $3, $4 }' "$summary")"
      if [ -z "$line" ]; then
        echo "pnr: $nickname $corner $check slack missing"
        result=1
        continue
      fi
      read -r slack tns <<<"$line"
      path="$(awk -v c="$corner" -v k="${check}_path" '$1 == c && $2 == k && NF == 4 { print $3, "to", $4 }' "$summary")"
      if [ -z "$path" ]; then
        echo "pnr: $nickname $corner worst $check path missing"
        result=1
      fi
      echo "pnr: $nickname $corner worst $check slack $slack ps, total negative $tns ps, $path"
      if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
        result=1
      fi
    done
  done
  return $result
}

# one unit with the blocks that its config hardens
unit_flow() {
  local unit="$1" blocks block failed=0 fragment used
  blocks="$(env DESIGN_NAME="$unit" make -C "$FLOW_HOME" --no-print-directory \
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build" print-BLOCKS | sed -n 's/^BLOCKS: *//p')"
  for block in $blocks; do
    if [ ! -s "$root/syn/$block/config.mk" ]; then
      echo "pnr: $unit block $block has no config in syn/$block"
      failed=1
      continue
    fi
    layout "$block" "${unit}_$block" "$root/syn/$block/config.mk" finish generate_abstract || failed=1
  done
  if [ "$failed" != 0 ]; then
    echo "pnr: $unit not assembled, a block failed"
    return 1
  fi
  # Every unit but the island itself is timed with its own port budget. A unit
  # whose budget changed since its last run is started again from synthesis,
  # because the flow does not track the budget as a dependency.
  if [ "$unit" = cw_dcls_top ]; then
    layout "$unit" "$unit" "$root/syn/config.mk" finish
    return
  fi
  fragment="$budgets/$unit.sdc"
  if [ ! -s "$fragment" ]; then
    echo "pnr: $unit has no port budget in $fragment, run make synth first"
    return 1
  fi
  used="$build/budgets/$unit.sdc"
  if ! cmp -s "$fragment" "$used"; then
    env DESIGN_NAME="$unit" make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk" \
      WORK_HOME="$build" clean_all >/dev/null 2>&1
    mkdir -p "$build/budgets"
    cp "$fragment" "$used"
  fi
  echo "pnr: $unit port budget $(grep -c '^set_' "$used") ports from $fragment"
  CW_BUDGET_SDC="$used" layout "$unit" "$unit" "$root/syn/config.mk" finish
}

# Each unit writes its report and its exit code to files of its own, and the
# report is printed as the unit ends. A unit that leaves no exit code failed.
echo "pnr: $# units, $jobs_max at a time with $NUM_CORES flow threads each"
for unit in "$@"; do
  rm -f "$build/status/$unit.rc" "$build/status/$unit.out"
done
print_done() {
  local unit
  for unit in "$@"; do
    if [ -e "$build/status/$unit.rc" ] && [ ! -e "$build/status/$unit.shown" ]; then
      cat "$build/status/$unit.out"
      : >"$build/status/$unit.shown"
    fi
  done
}
for unit in "$@"; do
  rm -f "$build/status/$unit.shown"
done
available_gb() {
  awk '$1 == "MemAvailable:" { print int($2 / 1048576) }' /proc/meminfo
}
for unit in "$@"; do
  while true; do
    print_done "$@"
    running="$(jobs -rp | wc -l)"
    if [ "$running" -eq 0 ] ||
      { [ "$running" -lt "$jobs_max" ] && [ "$(available_gb)" -ge "$memory_min" ]; }; then
      break
    fi
    if [ "$running" -ge "$jobs_max" ]; then
      wait -n
    else
      sleep 30
    fi
  done
  echo "pnr: $unit started"
  (
    unit_flow "$unit" >"$build/status/$unit.out" 2>&1
    echo $? >"$build/status/$unit.rc"
  ) &
done
wait
print_done "$@"

status=0
failed=()
for unit in "$@"; do
  rc="$(cat "$build/status/$unit.rc" 2>/dev/null || echo missing)"
  if [ "$rc" != 0 ]; then
    failed+=("$unit")
    status=1
  fi
done
if [ "$status" != 0 ]; then
  echo "pnr: failed ${failed[*]}"
else
  echo "pnr: all $# units passed"
fi
exit $status
