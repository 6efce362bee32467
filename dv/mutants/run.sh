#!/usr/bin/env bash
# usage: run.sh BUILD_DIR [ID...]
# applies each mutant to a copy of the tree and runs its test; a mutant must be killed
set -uo pipefail

# --summary: the verdicts that runs of single rows left in the build folder, every row named must have one
if [ "${1:-}" = --summary ]; then
  build=$2
  shift 2
  if [ $# -eq 0 ]; then
    echo "mutants: no row named"
    exit 1
  fi
  killed=0
  failed=0
  waived=0
  for id in "$@"; do
    verdict=$(cat "$build/$id.verdict" 2>/dev/null || echo missing)
    line=$(grep -m1 "^$id " "$build/$id.out" 2>/dev/null || echo "$id no result")
    echo "$line"
    if [ "$verdict" = 0 ] && [ "$line" = "$id killed" ]; then
      killed=$((killed + 1))
    elif [ "$verdict" = 0 ] && [ "$line" = "$id waived" ]; then
      waived=$((waived + 1))
    else
      failed=$((failed + 1))
    fi
  done
  echo "mutants: $killed killed, $failed not killed or not run, $waived waived"
  [ "$failed" -eq 0 ]
  exit
fi

build=${1:-build/mutants}
shift || true
table=dv/mutants/mutants.tsv
root=$(pwd)
mkdir -p "$build"
killed=0
survived=0
waived=0
while IFS=$'\t' read -r id unit file line kind old new test; do
  [ "$id" = id ] && continue
  if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  if grep -qE "^$id\s" dv/mutants/waivers.tsv 2>/dev/null; then
    echo "$id waived"
    waived=$((waived + 1))
    continue
  fi
  copy=$build/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar cf - --exclude=./build --exclude=./.git .) | (cd "$copy" && tar xf -)
  # the tests find spike and its library in build/venv, which the copy shares
  if [ -d "$root/build/venv" ]; then
    mkdir -p "$copy/build"
    ln -s "$root/build/venv" "$copy/build/venv"
  fi
  original=$(sed -n "${line}p" "$copy/$file")
  mutated=${original/"$old"/"$new"}
  if [ "$original" = "$mutated" ]; then
    echo "$id line gone: $file:$line"
    survived=$((survived + 1))
    continue
  fi
  python3 - "$copy/$file" "$line" "$mutated" <<'PY'
import sys
path, line, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split('\n')
lines[line - 1] = text
open(path, 'w').write('\n'.join(lines))
PY
  if ! (cd "$copy" && verilator --lint-only -Wno-fatal -f rtl/cw_default.f --top-module cw_dcls_top > mutant_lint.log 2>&1 < /dev/null); then
    echo "$id does not build: $file:$line"
    survived=$((survived + 1))
    continue
  fi
  # A unit row names the unit and optionally its tests (unit-bus:tb_gate,tb_regs). It builds in the
  # folder that make unit uses, so that ccache finds the unit's objects under the same relative paths.
  command=$test
  if [[ "$test" =~ ^unit-([a-z/]+)(:([a-z0-9_,]+))?$ ]]; then
    unit=${BASH_REMATCH[1]}
    tests=${BASH_REMATCH[3]//,/ }
    script=dv/unit/$unit/run.sh
    if [ ! -f "$copy/$script" ]; then
      echo "$id has no unit $unit"
      survived=$((survived + 1))
      continue
    fi
    if [ -n "$tests" ] && ! (cd "$copy" && grep -q select_init "$script" &&
      CW_TESTS="$tests" CW_TESTS_CHECK=1 bash "$script" "build/unit/$unit" >/dev/null 2>&1 < /dev/null); then
      echo "$id names a test that $script does not know: $tests"
      survived=$((survived + 1))
      continue
    fi
    command="CW_TESTS='$tests' bash $script build/unit/$unit"
  fi
  # the limit only stops a hang, and a machine with two processors running the rest of make ci
  # beside the mutant needs several times the few minutes that the longest test takes alone
  (cd "$copy" && timeout "${MUTANT_WALL:-3600}" bash -c "$command" > mutant_test.log 2>&1 < /dev/null)
  status=$?
  cp "$copy/mutant_test.log" "$build/$id.test.log"
  if [ "$status" -eq 0 ]; then
    echo "$id survived: $file:$line '$old' -> '$new' ($test)"
    survived=$((survived + 1))
  elif [ "$status" -eq 124 ]; then
    # a wall-clock time-out is not a kill
    echo "$id timed out: $file:$line"
    survived=$((survived + 1))
  else
    echo "$id killed"
    killed=$((killed + 1))
  fi
  rm -rf "$copy"
done < <(cat "$table"; [ -n "$(tail -c1 "$table")" ] && echo)
echo "mutants: $killed killed, $survived not killed, $waived waived"
# every requested row must have been found and run
if [ $# -gt 0 ] && [ $((killed + survived + waived)) -ne $# ]; then
  echo "mutants: $# requested, $((killed + survived + waived)) found"
  exit 1
fi
[ "$survived" -eq 0 ]
