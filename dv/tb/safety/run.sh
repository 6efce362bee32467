#!/usr/bin/env bash
set -uo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="$(realpath -m "${1:-$root/build/safety}")"
seed=1
wall=1800
mkdir -p "$build/log" "$build/tb"
cd "$root"

known=dv/tests/safety_known_issues.txt
passed=0
failed=0
unexpected=0

report() {
  local name=$1 ok=$2 detail=$3
  if [ "$ok" = 1 ]; then
    passed=$((passed + 1))
    if grep -q "^$name " "$known" 2>/dev/null; then
      echo "FIXED $name: passes but is listed as a known issue"
    else
      echo "PASS  $name"
    fi
  else
    failed=$((failed + 1))
    if grep -q "^$name " "$known" 2>/dev/null; then
      echo "KNOWN $name: $detail"
    else
      echo "FAIL  $name: $detail"
      unexpected=$((unexpected + 1))
    fi
  fi
}

# reference model unit tests
if g++ -std=c++17 -O1 -Wall -Idv/tlm dv/tlm/cw_tlm.cpp dv/tlm/test_tlm.cpp -o "$build/test_tlm" \
  >"$build/log/test_tlm.build" 2>&1; then
  "$build/test_tlm" >"$build/log/test_tlm.log" 2>&1
  while read -r verdict name rest; do
    [ "$verdict" = PASS ] && report "$name" 1 ""
    [ "$verdict" = FAIL ] && report "${name%:}" 0 "$rest"
  done < <(grep -E '^(PASS|FAIL) ' "$build/log/test_tlm.log")
  grep -qE '^[0-9]+ passed, 0 failed$' "$build/log/test_tlm.log" || grep -q '^FAIL ' "$build/log/test_tlm.log" ||
    report tlm_unit 0 "model unit tests did not finish, see $build/log/test_tlm.log"
else
  report tlm_unit 0 "model unit tests did not build, see $build/log/test_tlm.build"
fi

# test program, and the same code moved by four compressed nops for the tests named *_shifted
build_program() {
  local name=$1 elf=$2
  shift 2
  riscv64-unknown-elf-gcc -march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany -nostdlib -nostartfiles \
    -O2 -g -I dv/tests/cases/common -T dv/tests/cases/common/link.ld "$@" \
    dv/tests/cases/common/crt0.S dv/tests/cases/safety/safety.c dv/tests/cases/safety/waits.S \
    -o "$elf" >"$build/log/$name.build" 2>&1 ||
    report "$name" 0 "program did not build, see $build/log/$name.build"
}
program="$build/safety.elf"
shifted="$build/safety_shifted.elf"
build_program safety_program "$program"
build_program safety_shifted "$shifted" -DSAFETY_PAD=4

# testbench against the default build, with the bound checkers when present
sva=()
[ -f dv/sva/cw_sva.f ] && sva=(-f dv/sva/cw_sva.f)

# COVERAGE names a folder for line and cover-point data, one file per test. That build leaves the
# symbol tables unoptimized, as the top-level runner does, because at -O1 they take most of its time.
coverage=()
optimize=-O1
if [ -n "${COVERAGE:-}" ]; then
  mkdir -p "$COVERAGE"
  coverage=(--coverage-line --coverage-user -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" --output-split 20000)
  optimize=
fi
# under make -j the model's compile joins make's jobserver, otherwise it takes every processor
. dv/tb/slots.sh
slots_init "${SAFETY_JOBS:-$(nproc)}"
threads=(--build-jobs "$(nproc)")
# The three benches of the default island compile with the same flags, in model folders at the same
# depth, so that ccache serves the model objects of the first build to the others. The top-level bench
# sets them, because it links the old string abi of libriscv.
spike_include=$(ls -d "$root"/build/venv/lib/python*/site-packages/riscv/data/include 2>/dev/null | head -n 1)
bench="$build/tb/obj/cw_safety"
if ! verilator --cc --exe --build "${threads[@]}" --assert --x-assign unique --x-initial unique --vpi --public-flat-rw \
  -Wno-fatal -Wno-lint -Wno-style -Irtl/include --top-module cw_dcls_top \
  -f rtl/cw_default.f "${sva[@]}" "${coverage[@]}" \
  -CFLAGS "-std=c++20 -D_GLIBCXX_USE_CXX11_ABI=0 $optimize -I$root/dv/tb -I$root/dv/tb/safety -I$root/dv/tlm \
  -I$spike_include" --Mdir "$build/tb/obj" -o cw_safety \
  dv/tb/safety/*.cpp dv/tb/tb_apb.cpp dv/tb/tb_axi.cpp dv/tb/tb_vpi.cpp dv/tb/tb_elf.cpp dv/tlm/cw_tlm.cpp \
  >"$build/log/bench.build" 2>&1 || [ ! -x "$bench" ]; then
  report safety_bench 0 "testbench did not build, see $build/log/bench.build"
else
  # tests side by side, each leaving its verdict in a file, reported in the order of the list
  run_one() {
    local name=$1 log="$build/log/$1.log" code line data=() elf=$program
    [[ $name == *_shifted ]] && elf=$shifted
    if [ -n "${COVERAGE:-}" ]; then
      rm -f "$COVERAGE/safety_$name.dat"
      data=(+verilator+coverage+file+"$COVERAGE/safety_$name.dat")
    fi

    # the bench counts assertion failures and fails the test, the limit lets later checks report too
    timeout "$wall" "$bench" +verilator+rand+reset+2 +verilator+seed+$seed +verilator+error+limit+100000 +seed=$seed \
      +test="$name" +program="$elf" "${data[@]}" >"$log" 2>&1
    code=$?
    if [ $code -eq 0 ] && grep -q "^PASS $name$" "$log"; then
      if [ -n "${COVERAGE:-}" ] && [ ! -f "$COVERAGE/safety_$name.dat" ]; then
        echo "0 no coverage data" >"$build/log/$name.verdict"
      else
        echo "1" >"$build/log/$name.verdict"
      fi
    else
      line=$(grep -m1 "^FAIL $name:" "$log" | cut -d' ' -f3-)
      [ $code -eq 124 ] && line="wall-clock limit of $wall s"
      [ -z "$line" ] && line="exit code $code, see $log"
      echo "0 $line" >"$build/log/$name.verdict"
    fi
  }

  names=()
  for name in $("$bench" +list); do
    [ -z "${ONLY:-}" ] || [[ " $ONLY " == *" $name "* ]] || continue
    names+=("$name")
    rm -f "$build/log/$name.verdict"
    slots_start run_one "$name"
  done
  slots_wait
  [ ${#names[@]} -gt 0 ] || report safety_list 0 "the testbench listed no test"

  for name in "${names[@]}"; do
    if ! read -r ok detail <"$build/log/$name.verdict"; then
      ok=0
      detail="no verdict, see $build/log/$name.log"
    fi
    report "$name" "$ok" "${detail:-}"
    grep -E '^(histogram|latency|campaign)' "$build/log/$name.log" | sed 's/^/      /'
  done
fi

echo "$passed passed, $failed failed"
[ $unexpected -eq 0 ]
