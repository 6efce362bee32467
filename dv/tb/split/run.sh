#!/bin/bash
# usage: run.sh <build dir> [test...]
set -u
build=${1:?usage: run.sh <build dir> [test...]}
shift
only=" $* "
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root"

spike=${SPIKE:-$root/build/venv/bin/spike}
cases=dv/tests/cases/split
status=0

echo "split: build"
if ! verilator --cc --exe --build -j 2 --assert --x-initial unique --vpi --public-flat-rw \
  -Wno-fatal -Wno-lint -Wno-style -Irtl/include --top-module cw_dcls_top \
  -f rtl/cw_default.f -f dv/sva/cw_sva.f dv/tb/split/split_bench.cpp dv/tb/tb_elf.cpp \
  -CFLAGS "-std=c++17 -I$root/dv/tb" -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" --output-split 20000 \
  -Mdir "$build/obj" -o split_bench > "$build/build.log" 2>&1; then
  echo "split: build failed, see $build/build.log"
  exit 1
fi

# program: source and hart, each linked into its own half of both tcms
compile() {
  riscv64-unknown-elf-gcc -march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany -nostdlib -nostartfiles \
    -O2 -g -I dv/tests/cases/common -I $cases -I include -T $cases/hart$2.ld \
    dv/tests/cases/common/crt0.S $cases/$1.c -o "$build/$1_hart$2.elf"
}

# spike sees the hart's own halves and devices as memory, the other half not at all
spike_run() {
  local elf=$1 hart=$2 log=$3 memory
  if [ "$hart" = 0 ]; then
    memory=0x80000000:0x8000,0x80010000:0x8000,0x60000000:0x1000
  else
    memory=0x80008000:0x8000,0x80018000:0x8000,0x60010000:0x1000
  fi
  memory=$memory,0x80020000:0x1000,0x40000000:0x1000,0x60020000:0x1000
  local pc
  pc=$(riscv64-unknown-elf-nm "$elf" | awk '$3 == "_start" { print "0x" $1 }')
  timeout 300 "$spike" --isa=rv64imac_zicsr_zifencei --priv=MU --pmpregions=8 -m$memory --pc=$pc \
    --hartids=$hart --log-commits -l --log="$log" "$elf"
}

# test name, program of hart 0, program of hart 1, options
tests=(
  "split_traffic hart0 hart1 +seed=1 +ready=60 +lat=8 +contend=64 +reset_at=20000 +lock"
  "split_backpressure hart0 hart1 +seed=2 +ready=25 +lat=24 +contend=64"
  "split_store store store +seed=3"
)

known=dv/tb/split/known_issues.txt
for entry in "${tests[@]}"; do
  read -r name program0 program1 options <<<"$entry"
  [ "$only" != "  " ] && [[ "$only" != *" $name "* ]] && continue
  out="$build/$name"
  rm -rf "$out"
  mkdir -p "$out"
  ok=1
  compile "$program0" 0 > "$out/compile.log" 2>&1 || ok=0
  compile "$program1" 1 >> "$out/compile.log" 2>&1 || ok=0
  if [ $ok = 1 ]; then
    spike_run "$build/${program0}_hart0.elf" 0 "$out/spike0.log" > "$out/spike.out" 2>&1 || ok=0
    spike_run "$build/${program1}_hart1.elf" 1 "$out/spike1.log" >> "$out/spike.out" 2>&1 || ok=0
  fi
  if [ $ok = 0 ]; then
    echo "FAIL  $name: program or spike run failed, see $out"
    status=1
    continue
  fi
  # shellcheck disable=SC2086
  timeout 1200 "$build/obj/split_bench" +elf0="$build/${program0}_hart0.elf" +elf1="$build/${program1}_hart1.elf" \
    +spike0="$out/spike0.log" +spike1="$out/spike1.log" +out="$out" $options > "$out/sim.log" 2>&1
  if grep -q "^TEST PASSED" "$out/sim.log"; then
    echo "PASS  $name: $(grep -E '^hart [01]: [0-9]+ retirements' "$out/sim.log" | tr '\n' ' ')"
  else
    reason=$(grep -m 1 "^FAIL" "$out/sim.log" || echo "no result, see $out/sim.log")
    if grep -q "^$name " "$known" 2>/dev/null; then
      echo "KNOWN $name: $reason"
    else
      echo "FAIL  $name: $reason"
    fi
    status=1
  fi
done

exit $status
