#!/usr/bin/env bash
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="$(realpath -m "${1:-$root/build/leaf}")"
mkdir -p "$build"
cd "$root"

verilator --cc --exe --build --build-jobs "$(nproc)" --assert \
  --x-assign unique --x-initial unique \
  -Irtl/include -Idv/unit/leaf \
  --top-module cw_core_leaf_tb \
  -CFLAGS "-O2 -std=c++17" \
  -Mdir "$build/obj" -o leaf_tb \
  rtl/core/cw_core_mul.v \
  rtl/core/cw_core_div.v \
  rtl/core/cw_core_pmp.v \
  rtl/core/cw_core_rvc.v \
  dv/sva/cw_core_leaf_chk.sv \
  dv/unit/leaf/cw_core_leaf_tb.sv \
  dv/unit/leaf/leaf_tb.cpp >"$build/build.log"

status=0
for seed in 1 2; do
  echo "leaf: seed $seed"
  "$build/obj/leaf_tb" +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed || status=1
done
exit $status
