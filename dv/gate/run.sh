#!/usr/bin/env bash
# usage: dv/gate/run.sh <out dir> <netlist>...
# The unit is taken from the flow's results path (results/<platform>/<unit>/base).
set -u

if [ $# -lt 2 ]; then
  echo "usage: $0 <out dir> <netlist>..." >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
shift
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"

# the platform's original cell models, whose flops start at x
models=("$cells"/asap7sc7p5t_*_RVT_TT_*.v)
if [ "${#models[@]}" -ne 5 ] || [ ! -s "${models[0]}" ]; then
  echo "gate-xstart: ASAP7 cell models not found in $cells"
  exit 1
fi

status=0
for netlist in "$@"; do
  unit=$(basename "$(dirname "$(dirname "$netlist")")")
  bench="$root/dv/gate/tb_${unit#cw_}.v"
  if [ ! -s "$netlist" ]; then
    echo "gate-xstart: $unit FAIL, netlist $netlist missing"
    status=1
    continue
  fi
  if [ ! -s "$bench" ]; then
    echo "gate-xstart: $unit FAIL, no testbench $bench"
    status=1
    continue
  fi
  if ! iverilog -g2005 -I "$root/rtl/include" -s "tb_${unit#cw_}" -o "$out/$unit.vvp" \
    "$bench" "$netlist" "$root/dv/gate/fakeram_models.v" "${models[@]}" \
    >"$out/$unit.build.log" 2>&1; then
    grep -v "^$cells" "$out/$unit.build.log" | tail -n 20
    echo "gate-xstart: $unit FAIL, does not build"
    status=1
    continue
  fi
  vvp -n "$out/$unit.vvp" >"$out/$unit.log" 2>&1
  grep "^gate-xstart:" "$out/$unit.log"
  if ! grep -q "^gate-xstart: $unit PASS" "$out/$unit.log"; then
    status=1
  fi
done

exit $status
