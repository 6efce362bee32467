#!/usr/bin/env bash
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="$(realpath -m "${1:-$root/build/bus}")"
mkdir -p "$build"
cd "$root"
. dv/unit/select.sh
select_init tb_gate tb_axi tb_regs tb_fault iv_fault

sva="dv/sva/cw_gate_chk.sv dv/sva/cw_axi_chk.sv dv/sva/cw_apb_chk.sv dv/sva/cw_fault_chk.sv dv/sva/cw_wdg_chk.sv dv/sva/cw_gate_rec_code_chk.sv dv/sva/cw_bus_bind.sv"
secded="rtl/common/cw_secded_enc.v rtl/common/cw_secded_dec.v"

# bench name, top module, extra sources
benches=(
  "tb_gate cw_gate rtl/bus/cw_gate.v rtl/bus/cw_gate_rec.v $secded"
  "tb_axi cw_axi_master rtl/bus/cw_axi_master.v"
  "tb_regs cw_bus_regs_tb rtl/bus/cw_apb_slave.v rtl/bus/cw_regs.v rtl/bus/cw_fault.v rtl/bus/cw_wdg.v dv/unit/bus/cw_bus_regs_tb.v"
  "tb_fault cw_bus_regs_tb rtl/bus/cw_apb_slave.v rtl/bus/cw_regs.v rtl/bus/cw_fault.v rtl/bus/cw_wdg.v dv/unit/bus/cw_bus_regs_tb.v"
)

status=0
passed=0
failed=0
for bench in "${benches[@]}"; do
  read -r name top sources <<<"$bench"
  selected "$name" || continue
  if ! verilator --cc --exe --build --build-jobs "$(nproc)" --assert --public-flat-rw \
    --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style \
    -Irtl/include -Idv/unit/bus \
    --top-module "$top" \
    -CFLAGS "-O1 -std=c++17" \
    -Mdir "$build/$name" -o "$name" \
    $sources $sva "dv/unit/bus/$name.cpp" >"$build/$name.log" 2>&1; then
    echo "$name: build failed, see $build/$name.log"
    status=1
    failed=$((failed + 1))
    continue
  fi
  for seed in 1 2; do
    log="$build/$name.seed$seed.out"
    "$build/$name/$name" +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed >"$log" 2>&1 || status=1
    grep -E "^FAIL|^  \[" "$log" || true
    result="$(grep -E "^$name: [0-9]+ passed, [0-9]+ failed$" "$log" || true)"
    if [ -z "$result" ]; then
      echo "$name: seed $seed did not finish, see $log"
      status=1
      failed=$((failed + 1))
      continue
    fi
    echo "$result (seed $seed)"
    read -r _ bench_passed _ bench_failed _ <<<"${result//,/}"
    passed=$((passed + bench_passed))
    failed=$((failed + bench_failed))
  done
done
# icarus is event driven, so it also shows a block that nothing wakes
name=iv_fault
if ! selected $name; then
  :
elif ! iverilog -g2005 -Irtl/include -o "$build/$name.vvp" rtl/bus/*.v $secded \
  dv/unit/bus/cw_fault_iv_tb.v >"$build/$name.log" 2>&1; then
  echo "$name: build failed, see $build/$name.log"
  status=1
  failed=$((failed + 1))
else
  if grep -E "never trigger" "$build/$name.log"; then
    status=1
    failed=$((failed + 1))
  fi
  vvp -n "$build/$name.vvp" >"$build/$name.out" 2>&1 || status=1
  grep -E "^FAIL|^  \[" "$build/$name.out" || true
  result="$(grep -E "^$name: [0-9]+ passed, [0-9]+ failed$" "$build/$name.out" || true)"
  if [ -z "$result" ]; then
    echo "$name: did not finish, see $build/$name.out"
    status=1
    failed=$((failed + 1))
  else
    echo "$result"
    read -r _ bench_passed _ bench_failed _ <<<"${result//,/}"
    passed=$((passed + bench_passed))
    failed=$((failed + bench_failed))
    [ "$bench_failed" -eq 0 ] || status=1
  fi
fi

echo "bus: $passed passed, $failed failed"
exit $status
