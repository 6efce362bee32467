#!/usr/bin/env bash
# usage: dv/unit/lockstep/run.sh <build dir>
set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 <build dir>" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
here=dv/unit/lockstep
cd "$root"

. dv/unit/select.sh
declare -A build_value=([default]=15 [no_split]=14 [no_rollback]=5 [no_periodic_selftest]=11 [no_triple]=7)
smoke_tests=()
for build in "${!build_value[@]}"; do
  smoke_tests+=("smoke_$build")
done
select_init skew skew_third fold rst cmp cmp_seed2 cmp_no_periodic cmp_no_triple pair "${smoke_tests[@]}"

# the build and the tests that use it
verilate() {
  local name=$1
  local tests=$2
  shift 2
  selected $tests || return 0
  rm -f "$out/$name.built"
  verilator --cc --exe --build --build-jobs "$(nproc)" -Wall -Wno-fatal --assert -CFLAGS -O1 \
    -Mdir "$out/$name" "$@" \
    >"$out/$name.log" 2>&1 || { echo "build of $name failed, see $out/$name.log"; return 1; }
  touch "$out/$name.built"
}

harness=(-Irtl/include --public-flat-rw --top-module cw_lockstep_harness $here/cw_lockstep_harness.v
  rtl/lockstep/cw_skew.v rtl/lockstep/cw_cmp_lane.v rtl/lockstep/cw_cmp_selftest.v rtl/lockstep/cw_cmp.v
  dv/sva/cw_lockstep_chk.sv $here/tb_cmp.cpp -o tb_cmp)

# one build at a time, compiled in make's job slots or, outside make, on every processor
status=0
verilate skew skew -Irtl/include -GWIDTH=100 rtl/lockstep/cw_skew.v $here/tb_skew.cpp -o tb_skew || status=1
verilate skew_third skew_third -Irtl/include -GWIDTH=100 -GDEPTH=4 -CFLAGS -DCW_SKEW_DEPTH=4 rtl/lockstep/cw_skew.v \
  $here/tb_skew.cpp -o tb_skew || status=1
verilate fold fold -Irtl/include rtl/lockstep/cw_tap_fold.v $here/tb_fold.cpp -o tb_fold || status=1
verilate rst rst rtl/common/cw_rst_sync.v rtl/common/cw_sync.v $here/tb_rst.cpp -o tb_rst || status=1
verilate cmp "cmp cmp_seed2" "${harness[@]}" || status=1
verilate cmp_no_periodic cmp_no_periodic -DCW_NO_PERIODIC_SELFTEST -CFLAGS -DCW_NO_PERIODIC_SELFTEST \
  "${harness[@]}" || status=1
verilate cmp_no_triple cmp_no_triple -GTRIPLE=0 -CFLAGS -DCW_HARNESS_TRIPLE=0 "${harness[@]}" || status=1
verilate pair pair -Irtl/include --public-flat-rw --top-module cw_lockstep_pair -f rtl/core.f \
  rtl/common/cw_secded_dec.v rtl/lockstep/cw_skew.v rtl/lockstep/cw_skew_bank.v rtl/lockstep/cw_tap_fold.v \
  rtl/lockstep/cw_cmp_lane.v rtl/lockstep/cw_cmp_selftest.v rtl/lockstep/cw_cmp.v rtl/lockstep/cw_cmp_pass.v \
  rtl/cw_lockstep_pair.v \
  dv/sva/cw_lockstep_chk.sv $here/tb_pair.cpp -o tb_pair || status=1
# CW_UNIT_ONLY leaves out the top-level smoke builds, for quick reruns of the unit benches
smoke_builds=("${!build_value[@]}")
if [ -n "${CW_UNIT_ONLY:-}" ]; then
  smoke_builds=()
fi
for build in "${smoke_builds[@]}"; do
  verilate "smoke_$build" "smoke_$build" -f rtl/cw_$build.f -f dv/sva/cw_sva.f $here/smoke.vlt \
    --top-module cw_dcls_top $here/tb_smoke.cpp -o tb_smoke || status=1
done

# a test whose build failed is reported as failing, never run from an older binary
run() {
  local name=$1
  local build=$2
  shift 2
  selected "$name" || return 0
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

run skew skew "$out/skew/tb_skew"
run skew_third skew_third "$out/skew_third/tb_skew"
run fold fold "$out/fold/tb_fold"
run rst rst "$out/rst/tb_rst"
run cmp cmp "$out/cmp/tb_cmp" +seed=1
run cmp_seed2 cmp "$out/cmp/tb_cmp" +seed=2
run cmp_no_periodic cmp_no_periodic "$out/cmp_no_periodic/tb_cmp" +seed=1
run cmp_no_triple cmp_no_triple "$out/cmp_no_triple/tb_cmp" +seed=1
run pair pair "$out/pair/tb_pair" +seed=1
for build in "${smoke_builds[@]}"; do
  run "smoke_$build" "smoke_$build" "$out/smoke_$build/tb_smoke" "+build=${build_value[$build]}"
done

exit $status
