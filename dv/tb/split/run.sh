#!/bin/bash
# usage: run.sh <build dir> [test...]
set -u
build=${1:?usage: run.sh <build dir> [test...]}
shift
only=" $* "
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build/tb"
build=$(cd "$build" && pwd)
cd "$root"

spike=${SPIKE:-$root/build/venv/bin/spike}
cases=dv/tests/cases/split
status=0

# COVERAGE names a folder for line and cover-point data, one file per test
coverage=()
if [ -n "${COVERAGE:-}" ]; then
  mkdir -p "$COVERAGE"
  coverage=(--coverage-line --coverage-user)
fi

# the co-simulation links the libriscv of the spike package, built with the old string abi
spike_data=$(ls -d build/venv/lib/python*/site-packages/riscv/data 2>/dev/null | head -n 1)
if [ ! -f "$spike_data/lib/libriscv.so" ]; then
  echo "split: libriscv from the spike package not found under build/venv"
  exit 1
fi
spike_data=$root/$spike_data

# under make -j the model's compile joins make's jobserver, otherwise it takes every processor
. dv/tb/slots.sh
slots_init "${SPLIT_JOBS:-$(nproc)}"
threads=(--build-jobs "$(nproc)")

# same flags and model folder depth as the top-level bench, whose model objects ccache then serves
echo "split: build"
if ! verilator --cc --exe --build "${threads[@]}" --assert --x-assign unique --x-initial unique --vpi --public-flat-rw \
  -Wno-fatal -Wno-lint -Wno-style -Irtl/include --top-module cw_dcls_top "${coverage[@]}" \
  -f rtl/cw_default.f -f dv/sva/cw_sva.f dv/tb/split/split_bench.cpp dv/tb/tb_elf.cpp dv/tb/tb_cosim.cpp \
  -CFLAGS "-std=c++20 -D_GLIBCXX_USE_CXX11_ABI=0 -I$root/dv/tb -I$root/dv/tb/safety -I$root/dv/tlm \
  -I$spike_data/include" \
  -LDFLAGS "-L$spike_data/lib -lriscv -Wl,-rpath,$spike_data/lib" \
  -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" --output-split 20000 \
  -Mdir "$build/tb/obj" -o split_bench > "$build/build.log" 2>&1; then
  echo "split: build failed, see $build/build.log"
  exit 1
fi

# program: source, hart and elf, each linked into its own half of both tcms, or the whole of both
# for a lockstep run
compile() {
  local script=$cases/hart$2.ld
  [ "$2" = lockstep ] && script=dv/tests/cases/common/link.ld
  riscv64-unknown-elf-gcc -march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany -nostdlib -nostartfiles \
    -O2 -g -I dv/tests/cases/common -I $cases -I include -T $script \
    dv/tests/cases/common/crt0.S $cases/$1.c -o "$3"
}

# spike sees the hart's own halves and devices as memory, the other half not at all
spike_run() {
  local elf=$1 hart=$2 log=$3 memory
  if [ "$hart" = 0 ]; then
    memory=0x80000000:0x8000,0x80010000:0x8000,0x60000000:0x1000
  elif [ "$hart" = 1 ]; then
    memory=0x80008000:0x8000,0x80018000:0x8000,0x60010000:0x1000
  else
    memory=0x80000000:0x10000,0x80010000:0x10000,0x60000000:0x1000
    hart=0
  fi
  memory=$memory,0x80020000:0x1000,0x40000000:0x1000,0x60020000:0x1000
  local pc
  pc=$(riscv64-unknown-elf-nm "$elf" | awk '$3 == "_start" { print "0x" $1 }')
  timeout 300 "$spike" --isa=rv64imac_zicsr_zifencei --priv=MU --pmpregions=8 -m$memory --pc=$pc \
    --hartids=$hart --log-commits -l --log="$log" "$elf"
}

# Test name, programs of hart 0 and hart 1 in split runs, program of lockstep runs (- for none),
# options. With +cosim each hart is co-simulated, because its interrupts come from the testbench's
# lines at times that a stand-alone spike run cannot know. The irq tests raise the timer and
# external lines of both harts in the same cycles (same) and apart, and debug requests on both
# harts, on hart 1 alone and on hart 0 alone.
#
# The bus_timer tests run one program on both harts, whose first device accesses meet on one AXI
# channel. Each access is answered in cycle a + BUS_TIMEOUT - 2 of its own valid (a), with core 0's
# address held for +hold cycles, and +late answers that core's first access one cycle later.
#
# The bus_stuck tests keep one channel (+stuck) not ready from core 0's first valid for +release
# cycles, so that core 0's first device access times out and still holds the channel. Core 1 presents
# its access together with core 0's, so it waits for the channel, or after reading the timeout in
# FAULT_STATUS (_after). In the other_ tests it uses the other channel. The _edge and _free tests
# accept the held address or data +release_after cycles after core 1 presents its access, so the
# channel is still held two cycles after the presentation, or already free. Once the late response
# is over, the testbench writes SCRUB_INTERVAL, which both programs wait for.
tests=(
  "split_traffic hart0 hart1 - +seed=1 +ready=60 +lat=8 +contend=64 +reset_at=20000 +lock"
  "split_backpressure hart0 hart1 - +seed=2 +ready=25 +lat=24 +contend=64"
  "split_store store store - +seed=3"
  "split_irq_same irq irq - +cosim +seed=4 +ready=60 +lat=8 +period0=200 +period1=200 +ext0=1500-3000000/1500 +ext1=1500-3000000/1500 +debug0=1000-3000000/733 +debug1=1000-3000000/733 +expect_same"
  "split_irq_apart irq irq - +cosim +seed=5 +ready=40 +lat=20 +period0=170 +period1=290 +ext0=900-3000000/1300 +ext1=2000-3000000/2100 +debug1=600-3000000/577"
  "split_irq_reset irq irq - +cosim +seed=6 +ready=70 +lat=4 +period0=230 +period1=150 +ext0=700-3000000/1900 +ext1=700-3000000/1100 +debug0=800-3000000/911 +reset_at=6000"
  "mode_toggle_split hart0 hart1 - +seed=7 +contend=64 +toggle=7 +mode_write_at=3000"
  "mode_toggle_lockstep - - lockstep +seed=8 +phases=lockstep +toggle=6 +lock_phase=0 +mode_write_at=1500"
  "mode_split_lockstep store store lockstep +seed=9 +phases=split,lockstep,lockstep +toggle=5 +lock_phase=1 +mode_write_at=400"
  "bus_timer_load bus_load bus_load - +cosim +timed +bus_timeout=60 +fault_irq_en=1"
  "bus_timer_store bus_store bus_store - +cosim +timed +bus_timeout=60 +fault_irq_en=1"
  "bus_timer_load_hold bus_load bus_load - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +hold=30"
  "bus_timer_store_hold bus_store bus_store - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +hold=30"
  "bus_timer_load_hold_long bus_load bus_load - +cosim +timed +bus_timeout=100 +fault_irq_en=1 +hold=40"
  "bus_timer_store_hold_long bus_store bus_store - +cosim +timed +bus_timeout=100 +fault_irq_en=1 +hold=40"
  "bus_timer_load_late bus_load bus_load - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +late=1"
  "bus_timer_store_late bus_store bus_store - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +late=1"
  "bus_timer_load_hold_late bus_load bus_load - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +hold=30 +late=1"
  "bus_timer_store_late0 bus_store bus_store - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +late=0"
  "bus_stuck_load bus_stuck_load bus_stuck_load - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +release=200 +timeout=100000 +stuck=ar"
  "bus_stuck_load_after bus_stuck_load_after bus_stuck_load_after - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +release=200 +timeout=100000 +stuck=ar"
  "bus_stuck_store bus_stuck_store bus_stuck_store - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +release=200 +timeout=100000 +stuck=aw"
  "bus_stuck_store_after bus_stuck_store_after bus_stuck_store_after - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +release=200 +timeout=100000 +stuck=aw"
  "bus_stuck_data bus_stuck_store bus_stuck_store - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +release=200 +timeout=100000 +stuck=w"
  "bus_stuck_data_after bus_stuck_store_after bus_stuck_store_after - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +release=200 +timeout=100000 +stuck=w"
  "bus_stuck_other_store bus_stuck_other_store bus_stuck_other_store - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +release=200 +timeout=100000 +stuck=ar"
  "bus_stuck_other_load bus_stuck_other_load bus_stuck_other_load - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +release=200 +timeout=100000 +stuck=aw"
  "bus_stuck_load_edge bus_stuck_load_after bus_stuck_load_after - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +release=200 +timeout=100000 +stuck=ar +release_after=2"
  "bus_stuck_load_free bus_stuck_load_free bus_stuck_load_free - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +release=200 +timeout=100000 +stuck=ar +release_after=1"
  "bus_stuck_data_edge bus_stuck_store_after bus_stuck_store_after - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +release=200 +timeout=100000 +stuck=w +release_after=2"
  "bus_stuck_data_free bus_stuck_store_free bus_stuck_store_free - +cosim +timed +bus_timeout=60 +fault_irq_en=1 +release=200 +timeout=100000 +stuck=w +release_after=1"
)

# one test: programs, spike runs and the simulation, its verdict in the result file of its folder
run_one() {
  local name=$1 program0=$2 program1=$3 program_lockstep=$4 options=$5
  local out=$build/$name ok=1 hart program elf start reason arguments data
  rm -rf "$out"
  mkdir -p "$out"
  arguments=(+out="$out")
  : >"$out/compile.log"
  : >"$out/spike.out"
  for hart in 0 1; do
    program=$program0
    [ $hart = 1 ] && program=$program1
    [ "$program" = - ] && continue
    elf=$out/${program}_hart$hart.elf
    compile "$program" $hart "$elf" >>"$out/compile.log" 2>&1 || ok=0
    arguments+=(+elf$hart="$elf" +spike$hart="$out/spike$hart.log")
    if [ $ok = 1 ] && [[ " $options " != *" +cosim "* ]]; then
      spike_run "$elf" $hart "$out/spike$hart.log" >>"$out/spike.out" 2>&1 || ok=0
    fi
  done
  if [ "$program_lockstep" != - ]; then
    elf=$out/${program_lockstep}_hartlockstep.elf
    compile "$program_lockstep" lockstep "$elf" >>"$out/compile.log" 2>&1 || ok=0
    arguments+=(+lockstep_elf="$elf" +lockstep_spike="$out/spike_lockstep.log")
    [ $ok = 1 ] && { spike_run "$elf" lockstep "$out/spike_lockstep.log" >>"$out/spike.out" 2>&1 || ok=0; }
  fi
  if [ $ok = 0 ]; then
    echo "FAIL  $name: program or spike run failed, see $out" >"$out/result"
    return
  fi
  start=$SECONDS
  data=()
  if [ -n "${COVERAGE:-}" ]; then
    rm -f "$COVERAGE/split_$name.dat"
    data=(+verilator+coverage+file+"$COVERAGE/split_$name.dat")
  fi
  # shellcheck disable=SC2086
  timeout 1200 "$build/tb/obj/split_bench" "${arguments[@]}" $options "${data[@]}" >"$out/sim.log" 2>&1
  if [ -n "${COVERAGE:-}" ] && [ ! -f "$COVERAGE/split_$name.dat" ] && grep -q "^TEST PASSED" "$out/sim.log"; then
    echo "FAIL  $name: no coverage data" >"$out/result"
  elif grep -q "^TEST PASSED" "$out/sim.log"; then
    echo "PASS  $name ($((SECONDS - start)) s): $(grep -E '^(hart [01]|lockstep): [0-9]+ ret' "$out/sim.log" |
      tr '\n' ' ')" >"$out/result"
  else
    reason=$(grep -m 1 "^FAIL" "$out/sim.log" || echo "no result, see $out/sim.log")
    if grep -q "^$name " "$known" 2>/dev/null; then
      echo "KNOWN $name: $reason" >"$out/result"
    else
      echo "FAIL  $name: $reason" >"$out/result"
    fi
  fi
}

known=dv/tb/split/known_issues.txt
names=()
for entry in "${tests[@]}"; do
  read -r name program0 program1 program_lockstep options <<<"$entry"
  [ "$only" != "  " ] && [[ "$only" != *" $name "* ]] && continue
  names+=("$name")
  rm -f "$build/$name/result"
  slots_start run_one "$name" "$program0" "$program1" "$program_lockstep" "$options"
done
slots_wait

for name in "${names[@]}"; do
  if [ -f "$build/$name/result" ]; then
    cat "$build/$name/result"
    grep -q "^FAIL" "$build/$name/result" && status=1
  else
    echo "FAIL  $name: no result, see $build/$name"
    status=1
  fi
done

if [ ${#names[@]} = 0 ]; then
  echo "FAIL  no test matches$only"
  status=1
fi
exit $status
