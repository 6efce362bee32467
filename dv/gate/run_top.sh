#!/usr/bin/env bash
# usage: dv/gate/run_top.sh <netlist> <out dir> [program]
#        dv/gate/run_top.sh --rtl <file list> <out dir> [program]
set -u

rtl=0
if [ "${1:-}" = "--rtl" ]; then
  rtl=1
  shift
fi
if [ $# -lt 2 ]; then
  echo "usage: $0 [--rtl] <netlist or file list> <out dir> [program]" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
design=$(realpath -m "$1")
out=$(mkdir -p "$2" && cd "$2" && pwd)
program=${3:-smoke}
cases="$root/dv/tests/cases"

# Icarus resolves a nested -f against the including list, so the lists,
# written relative to the repository root, are expanded here.
expand_list() {
  local line
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      -f\ *) expand_list "$root/${line#-f }" ;;
      +incdir+*) echo "-I$root/${line#+incdir+}" ;;
      +define+*) echo "-D${line#+define+}" ;;
      "") ;;
      *) echo "$root/$line" ;;
    esac
  done <"$1"
}

if [ "$rtl" -eq 1 ]; then
  label=rtl-xstart
  if [ ! -s "$design" ]; then
    echo "$label: FAIL, file list $design missing"
    exit 1
  fi
  mapfile -t sources < <(expand_list "$design")
else
  label=gate-top
  : "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
  cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
  if [ ! -s "$design" ]; then
    echo "$label: FAIL, netlist $design missing"
    exit 1
  fi
  models=("$cells"/asap7sc7p5t_*_RVT_TT_*.v)
  if [ "${#models[@]}" -ne 5 ] || [ ! -s "${models[0]}" ]; then
    echo "$label: FAIL, ASAP7 cell models not found in $cells"
    exit 1
  fi
  sources=("$design" "$root/dv/gate/fakeram_models.v" "${models[@]}")
fi

# A program is looked up as the top-level tests do (folder/name, else cases/top), and a bare
# name that is not in cases/top is taken from the one case folder that holds it.
find_program() {
  local candidates=() suffix folder
  for suffix in c S; do
    if [[ "$program" == */* ]]; then
      candidates+=("$cases/$program.$suffix")
    else
      candidates+=("$cases/top/$program.$suffix")
    fi
  done
  mapfile -t candidates < <(ls "${candidates[@]}" 2>/dev/null)
  if [ "${#candidates[@]}" -eq 0 ] && [[ "$program" != */* ]]; then
    mapfile -t candidates < <(ls "$cases"/*/"$program".[cS] 2>/dev/null)
  fi
  if [ "${#candidates[@]}" -ne 1 ]; then
    return 1
  fi
  echo "${candidates[0]}"
}
if ! source_file=$(find_program); then
  echo "$label: FAIL, no single source for program $program in $cases"
  exit 1
fi
access_list="${source_file%.*}.axi"
if [ ! -s "$access_list" ]; then
  echo "$label: FAIL, expected access list $access_list missing"
  exit 1
fi
name=$(basename "${source_file%.*}")

# program image as 32-bit words from the base of each tcm
cd "$out"
if ! riscv64-unknown-elf-gcc -march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany -nostdlib \
  -nostartfiles -O2 -I "$cases/common" -I "$root/include" -T "$cases/common/link.ld" \
  "$cases/common/crt0.S" "$source_file" -o "$name.elf"; then
  echo "$label: FAIL, $program does not compile"
  exit 1
fi
riscv64-unknown-elf-objcopy -O binary -j .text.init -j .text.debug -j .text -j .rodata \
  "$name.elf" itcm.bin
riscv64-unknown-elf-objcopy -O binary -j .data "$name.elf" dtcm.bin
for tcm in itcm dtcm; do
  od -An -tx4 -v -w4 "$tcm.bin" | tr -d ' ' >"$tcm.hex"
done
cp "$access_list" expect.axi

if ! iverilog -g2005 -I "$root/rtl/include" -s tb_top -o top.vvp "$root/dv/gate/tb_top.v" \
  "${sources[@]}" >build.log 2>&1; then
  if [ "$rtl" -eq 1 ]; then
    tail -n 20 build.log
  else
    grep -v "^$cells" build.log | tail -n 20
  fi
  echo "$label: FAIL, does not build"
  exit 1
fi
start=$SECONDS
vvp -n top.vvp +itcm_words="$(wc -l <itcm.hex)" +dtcm_words="$(wc -l <dtcm.hex)" >top.log 2>&1
echo "gate-top: simulation took $((SECONDS - start)) s" >>top.log
grep "^gate-top:" top.log | sed "s/^gate-top:/$label:/"
grep -q "^gate-top: PASS" top.log
