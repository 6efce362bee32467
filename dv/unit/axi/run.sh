#!/bin/bash
# usage: run.sh <build dir>
set -u
build=${1:?usage: run.sh <build dir>}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root"
. dv/unit/select.sh
select_init default no_split

status=0

# the bind file also names the other bus units, which this build does not contain
for define in "" "+define+CW_NO_SPLIT"; do
  name=default
  [ -n "$define" ] && name=no_split
  selected $name || continue
  echo "axi: build $name"
  if ! verilator --cc --exe --build --build-jobs "$(nproc)" -O2 --assert --public-flat-rw \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $define \
    -Irtl/include --top-module cw_axi_master rtl/bus/cw_axi_master.v \
    dv/sva/cw_axi_chk.sv dv/unit/axi/tb_axi_arb.cpp \
    -CFLAGS "-O2 -std=c++17" -Mdir "$build/$name" -o tb_axi_arb > "$build/$name.build.log" 2>&1; then
    echo "axi: build $name failed, see $build/$name.build.log"
    status=1
    continue
  fi
  [ "$name" = no_split ] && continue
  for seed in 1 2; do
    "$build/$name/tb_axi_arb" --seed=$seed > "$build/$name.$seed.log" 2>&1
    rc=$?
    grep -E "^(PASS|FAIL|ERROR)" "$build/$name.$seed.log" | head -n 20
    tail -n 1 "$build/$name.$seed.log"
    [ $rc -eq 0 ] || status=1
  done
done

exit $status
