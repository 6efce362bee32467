#!/usr/bin/env bash
# usage: dv/unit/recovery/rb/run.sh <build dir>
set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 <build dir>" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../../../.." && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
here=dv/unit/recovery/rb
cd "$root"
. dv/unit/select.sh
select_init lint tb_rb tb_recovery

status=0
passed=0
failed=0

# lint of the controller on its own
if selected lint && ! verilator --lint-only -Wall -Irtl/include --top-module cw_rb_ctl rtl/common/cw_secded_dec.v \
  rtl/recovery/cw_rb_ctl.v >"$out/lint.log" 2>&1; then
  echo "lint of cw_rb_ctl failed, see $out/lint.log"
  status=1
  failed=$((failed + 1))
fi

# controller with stand-ins, then the whole subsystem with its four units
recovery="rtl/common/cw_ram_sp.v rtl/common/cw_secded_enc.v rtl/common/cw_secded_dec.v
  $(grep -v '^+' rtl/recovery.f | tr '\n' ' ')"
benches=(
  "tb_rb cw_rb_ctl rtl/common/cw_secded_dec.v rtl/recovery/cw_rb_ctl.v dv/sva/cw_rb_ctl_chk.sv"
  "tb_recovery cw_recovery $recovery dv/sva/cw_rb_ctl_chk.sv dv/sva/cw_recovery_chk.sv
    dv/sva/cw_recovery_formal_chk.sv"
)

for bench in "${benches[@]}"; do
  read -r name top sources <<<"$(echo $bench)"
  selected "$name" || continue
  if ! verilator --cc --exe --build --build-jobs "$(nproc)" --assert --public-flat-rw \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    -Irtl/include --top-module "$top" \
    -CFLAGS "-O1 -std=c++17 -I$root/dv/unit/bus -I$root/dv/unit/tcm" \
    -Mdir "$out/$name" -o "$name" \
    $sources $here/$name.cpp >"$out/$name.log" 2>&1; then
    echo "$name: build failed, see $out/$name.log"
    status=1
    failed=$((failed + 1))
    continue
  fi

  for seed in 1 2; do
    log="$out/$name.seed$seed.out"
    "$out/$name/$name" +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed >"$log" 2>&1 || status=1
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

echo "rb: $passed passed, $failed failed"
exit $status
