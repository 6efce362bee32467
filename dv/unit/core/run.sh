#!/usr/bin/env bash
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$ROOT"
BUILD=$(realpath -m "${1:-$ROOT/build/core}")
CASES=$ROOT/dv/tests/cases/core
SPIKE=${SPIKE:-$ROOT/build/venv/bin/spike}
[ -x "$SPIKE" ] || SPIKE=$(command -v spike || true)
CC=riscv64-unknown-elf-gcc
ARCH="-march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany -nostdlib -nostartfiles"
# Spike needs zicntr named to model the cycle, time and instret counters the core implements
SPIKE_ISA=rv64imac_zicsr_zifencei_zicntr
SPIKE_MEM=-m0x80000000:0x20000,0x40000000:0x10000

mkdir -p "$BUILD/prog"

# program name, then extra testbench arguments
TESTS=(
  "alu"
  "branch"
  "memory"
  "muldiv"
  "atomic"
  "csr"
  "trap"
  "pmp"
  "kernel +stall=0"
  "kernel +ckpt=71 +rollback=3 +seed=21"
  "irq +async"
  "debug +async"
  "branch +stall=60 +seed=7"
  "memory +stall=50 +seed=3"
  "memory +ckpt=97"
  "atomic +ckpt=53 +rollback=2"
  "memory +ckpt=61 +rollback=1 +seed=5"
  "loaduse"
  "loaduse +stall=50 +seed=3"
  "trap +ckpt=41 +rollback=3 +seed=9"
  "pmp +ckpt=37 +rollback=2 +seed=13"
  "memory +gate +stall=30"
  "pmp +gate +ckpt=29 +seed=6"
  "irq +async +gate +seed=8"
  "irq +async +replay"
  "debug +async +replay +stall=30 +seed=4"
  "csr +replay"
  "counter"
  "counter +replay +horizon=30 +boot_hold=400"
  "counter +replay +horizon=55 +boot_hold=400 +stall=40 +seed=12"
  "hold +input_hold"
  "hold +input_hold +stall=40 +seed=11"
  "alu +flip"
  "kernel +freeze=20 +tap=30 +seed=31"
  "memory +freeze=30 +tap=20 +stall=30 +seed=32"
  "atomic +freeze=20 +tap=50 +ckpt=53 +rollback=2 +seed=33"
  "trap +freeze=25 +tap=40 +ckpt=41 +rollback=3 +seed=34"
  "muldiv +freeze=30 +tap=20 +seed=35"
  "csr +freeze=20 +tap=30 +seed=36"
  "pmp +freeze=20 +tap=30 +gate +ckpt=29 +seed=37"
  "irq +async +freeze=20 +tap=30 +seed=38"
  "debug +async +replay +freeze=15 +tap=20 +seed=39"
  "counter +replay +horizon=55 +boot_hold=400 +freeze=20 +tap=20 +seed=40"
  "hold +input_hold +freeze=20 +tap=20 +seed=41"
  "kernel +freeze_reset=900 +freeze=10 +tap=10 +seed=42"
)

# the tests are named by their program
. dv/unit/select.sh
select_init $(printf '%s\n' "${TESTS[@]}" | cut -d' ' -f1 | sort -u)

verilator --cc --exe --build --build-jobs "$(nproc)" -O2 --assert --public-flat-rw -Wno-fatal \
  -Mdir "$BUILD/obj" -f rtl/core.f dv/sva/cw_core_chk.sv --top-module cw_core \
  -CFLAGS "-O1" dv/unit/core/tb_core.cpp >"$BUILD/verilator.log" 2>&1 ||
  { cat "$BUILD/verilator.log"; exit 1; }
SIM=$BUILD/obj/Vcw_core

failed=0
for entry in "${TESTS[@]}"; do
  read -r name args <<<"$entry"
  selected "$name" || continue
  [ -f "$CASES/$name.S" ] || { echo "$name: FAIL (missing program)"; failed=1; continue; }
  elf=$BUILD/prog/$name.elf
  $CC $ARCH -I"$CASES" -T "$CASES/link.ld" "$CASES/crt.S" "$CASES/$name.S" -o "$elf"
  riscv64-unknown-elf-objcopy -O binary "$elf" "$BUILD/prog/$name.bin"
  tohost=$(riscv64-unknown-elf-nm "$elf" | awk '$3 == "tohost" { print $1 }')
  spike_end=$(riscv64-unknown-elf-nm "$elf" | awk '$3 == "spike_end" { print $1 }')
  log=$BUILD/prog/$name.spike
  # A program that waits for an interrupt never ends in spike, so its run stops after 200,000
  # instructions, far past any program's end or first asynchronous event.
  if [ ! -f "$log" ] || [ "$elf" -nt "$log" ]; then
    timeout 60 "$SPIKE" --instructions=200000 -l --log-commits --isa=$SPIKE_ISA --priv=MU --pmpregions=8 $SPIKE_MEM \
      --pc=0x80000000 "$elf" 2>"$log" >/dev/null || true
  fi
  tag=$name${args:+_$(echo "$args" | tr -c 'a-z0-9\n' '_')}
  if ! "$SIM" +image="$BUILD/prog/$name.bin" +tohost="$tohost" +spike="$log" ${spike_end:++spike_end=$spike_end} \
    +trace="$BUILD/prog/$tag.trace" $args; then
    # a failing program can run to the cycle watchdog, so the run stops at the first one
    echo "$tag: stopping at the first failing program"
    exit 1
  fi
done

exit $failed
