#!/usr/bin/env bash
# usage: dv/unit/recovery/logs/run.sh <build dir>
set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 <build dir>" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../../../.." && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
here=dv/unit/recovery/logs
cd "$root"

status=0
common=(rtl/common/cw_ram_sp.v rtl/common/cw_secded_enc.v rtl/common/cw_secded_dec.v)

# the bare modules must lint clean, checkers are left out because they sample rst_n synchronously
for unit in undo_log replay_log; do
  echo "logs: lint cw_$unit"
  verilator --lint-only --quiet -Wall -Irtl/include --top-module cw_$unit rtl/recovery/cw_$unit.v "${common[@]}" ||
    status=1
  slang -q -Irtl/include --top cw_$unit rtl/recovery/cw_$unit.v "${common[@]}" || status=1
done

verilate() {
  local name=$1
  shift
  rm -f "$out/$name.built"
  verilator --cc --exe --build --build-jobs "$(nproc)" -Wall -Wno-SYNCASYNCNET --assert --public-flat-rw \
    --x-assign unique --x-initial unique -Irtl/include -CFLAGS "-O1 -std=c++17 -I$root/$here" \
    -Mdir "$out/$name" "$@" >"$out/$name.log" 2>&1 || {
    echo "build of $name failed, see $out/$name.log"
    return 1
  }
  touch "$out/$name.built"
}

verilate undo --top-module cw_undo_log rtl/recovery/cw_undo_log.v "${common[@]}" dv/sva/cw_undo_log_chk.sv \
  $here/tb_undo.cpp -o tb_undo || status=1
verilate replay --top-module cw_replay_log rtl/recovery/cw_replay_log.v "${common[@]}" \
  dv/sva/cw_replay_log_chk.sv $here/tb_replay.cpp -o tb_replay || status=1
# the overflow test breaks the full rule on purpose, so its build leaves the checkers out
verilate replay_unchecked --top-module cw_replay_log rtl/recovery/cw_replay_log.v "${common[@]}" \
  $here/tb_replay.cpp -o tb_replay || status=1

# a test whose build failed is reported as failing, never run from an older binary
run() {
  local name=$1
  local build=$2
  shift 2
  if [ ! -e "$out/$build.built" ]; then
    echo "FAIL $name, not built"
    status=1
  elif "$@" >"$out/$name.run.log" 2>&1; then
    echo "PASS $name"
  else
    echo "FAIL $name, see $out/$name.run.log"
    tail -5 "$out/$name.run.log"
    status=1
  fi
}

for test in fill unwind unwind_backpressure random ecc reset split stop uncorrectable forward; do
  for seed in 1 2; do
    run "undo_${test}_$seed" undo "$out/undo/tb_undo" --test=$test --seed=$seed +verilator+seed+$seed
  done
done

for test in record alarm full replay read_spacing vpos horizon_empty no_replay mismatch_read \
  mismatch_no_entry mismatch_skip mismatch_skip_read mismatch_cause mismatch_horizon ecc reset split random \
  stop_start stop_replay; do
  for seed in 1 2; do
    run "replay_${test}_$seed" replay "$out/replay/tb_replay" --test=$test --seed=$seed +verilator+seed+$seed
  done
done

for seed in 1 2; do
  run "replay_overflow_$seed" replay_unchecked "$out/replay_unchecked/tb_replay" --test=overflow --seed=$seed \
    +verilator+seed+$seed
done

exit $status
