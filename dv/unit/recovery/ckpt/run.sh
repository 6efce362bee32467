#!/usr/bin/env bash
# usage: dv/unit/recovery/ckpt/run.sh <build dir>
set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 <build dir>" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../../../.." && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
here=dv/unit/recovery/ckpt
cd "$root"

rtl=(rtl/recovery/cw_ckpt.v rtl/recovery/cw_ckpt_shadow.v rtl/recovery/cw_ckpt_csr.v rtl/common/cw_secded_enc.v)
status=0

# lint, no waivers beyond the ones in the shared include files
echo "ckpt: lint"
verilator --lint-only -Wall -Irtl/include --top-module cw_ckpt "${rtl[@]}" >"$out/lint.log" 2>&1 ||
  { echo "FAIL lint verilator, see $out/lint.log"; status=1; }
slang -q -Irtl/include --top cw_ckpt "${rtl[@]}" >>"$out/lint.log" 2>&1 ||
  { echo "FAIL lint slang, see $out/lint.log"; status=1; }
verilator --lint-only -Wall -Irtl/include --top-module cw_ckpt "${rtl[@]}" dv/sva/cw_ckpt_chk.sv \
  >"$out/lint_chk.log" 2>&1 || { echo "FAIL lint of the checker, see $out/lint_chk.log"; status=1; }

# testbench with the bound checker
echo "ckpt: build"
rm -f "$out/tb.built"
if verilator --cc --exe --build --build-jobs "$(nproc)" -Wall --assert -Irtl/include --top-module cw_ckpt \
  "${rtl[@]}" dv/sva/cw_ckpt_chk.sv $here/tb_ckpt.cpp -CFLAGS "-O2 -std=c++17 -I$root/$here" \
  -Mdir "$out/tb" -o tb_ckpt >"$out/build.log" 2>&1; then
  touch "$out/tb.built"
else
  echo "FAIL build, see $out/build.log"
  status=1
fi

# a test whose build failed is reported as failing, never run from an older binary
run() {
  local name=$1
  shift
  if [ ! -e "$out/tb.built" ]; then
    echo "FAIL $name, not built"
    status=1
  elif "$out/tb/tb_ckpt" "$@" >"$out/$name.log" 2>&1; then
    tail -n 1 "$out/$name.log"
  else
    echo "FAIL $name, see $out/$name.log"
    grep -m 5 -E "ERROR|Assertion|failed" "$out/$name.log"
    status=1
  fi
}

for test in interval device highwater held alarm_tap restore inactive reset forward; do
  for seed in 1 2; do
    run "$test.$seed" --test=$test --seed=$seed
  done
done
for seed in 1 2 3 4 5 6; do
  run "random.$seed" --test=random --seed=$seed
done

exit $status
