#!/usr/bin/env bash
# usage: run.sh BUILD_DIR [ID...] | run.sh --check [ID...] | run.sh --summary BUILD_DIR ID...
# applies each mutant to a copy of the tree and runs its test; a mutant must be killed
set -uo pipefail

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv

# The old text of a row must occur exactly once in its file, and the row's line must be the one line
# that the fault changes. A \n in the old and new text stands for a line break, so a row whose line
# repeats elsewhere takes in a neighbouring line. Reads rows (id, file, line, old, new and, to apply
# the fault, the file to write) on its input, and prints each row that breaks the rule.
locate() {
  python3 -c '
import sys

status = 0
for row in sys.stdin.read().splitlines():
    ident, path, line, old, new, *out = row.split("\t")
    line = int(line)
    old = old.replace("\\n", "\n")
    new = new.replace("\\n", "\n")

    def fail(reason):
        global status
        print(f"{ident} {path}:{line}: {reason}")
        status = 1

    try:
        text = open(path).read()
    except OSError:
        fail("no such file")
        continue

    # every occurrence, overlapping ones included
    starts = []
    position = text.find(old) if old else -1
    while position >= 0:
        starts.append(position)
        position = text.find(old, position + 1)
    if not starts:
        fail("old text not found")
        continue
    if len(starts) > 1:
        lines = ", ".join(str(text.count("\n", 0, start) + 1) for start in starts[:8])
        more = ", ..." if len(starts) > 8 else ""
        fail(f"old text found {len(starts)} times, on lines {lines}{more}")
        continue

    start = starts[0]
    mutated = text[:start] + new + text[start + len(old):]
    before = text.split("\n")
    after = mutated.split("\n")
    if len(before) != len(after):
        fail("old and new text differ in their number of lines")
        continue
    changed = ", ".join(str(n + 1) for n, pair in enumerate(zip(before, after)) if pair[0] != pair[1])
    if changed != str(line):
        fail(f"the fault falls on line {changed}, not on {line}" if changed else "the fault changes nothing")
        continue
    if out:
        open(out[0], "w").write(mutated)
sys.exit(status)
'
}

# --check: every row against the rule above, and the table's form, without running a mutant
if [ "${1:-}" = --check ]; then
  shift
  bad=0
  checked=0
  declare -A seen=()
  placements=$(mktemp)
  if [ ! -f "$table" ]; then
    echo "mutants: no $table"
    exit 1
  fi
  while IFS= read -r row; do
    echo "mutants: row of $(awk -F'\t' '{ print NF }' <<<"$row") fields, not 8: $row"
    bad=1
  done < <(awk -F'\t' 'NF != 8' "$table")
  while IFS=$'\t' read -r id unit file line kind old new test; do
    [ "$id" = id ] && continue
    if [ -n "${seen[$id]:-}" ]; then
      echo "$id: row repeated"
      bad=1
    fi
    seen[$id]=1
    if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then
      continue
    fi
    checked=$((checked + 1))
    if [[ ! "$id" =~ ^M[0-9]+$ ]] || [[ ! "$line" =~ ^[1-9][0-9]*$ ]] ||
      [[ ! "$kind" =~ ^(control|data)$ ]] || [ -z "$test" ]; then
      echo "$id: malformed row"
      bad=1
      continue
    fi
    printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" >>"$placements"
  done < <(cat "$table"; [ -n "$(tail -c1 "$table")" ] && echo)
  locate <"$placements" || bad=1
  rm -f "$placements"
  for id in "$@"; do
    if [ -z "${seen[$id]:-}" ]; then
      echo "$id: no such row"
      bad=1
    fi
  done
  if [ -f "$waivers" ]; then
    while read -r id _; do
      if [ -z "${seen[$id]:-}" ]; then
        echo "$id: waived, but not in the table"
        bad=1
      fi
    done <"$waivers"
    if [ "$(grep -c . "$waivers")" -gt 2 ]; then
      echo "mutants: more than two rows waived"
      bad=1
    fi
  fi
  if [ "$bad" -ne 0 ]; then
    echo "mutants: table check failed"
    exit 1
  fi
  echo "mutants: $checked rows checked, each old text found once on its line"
  exit 0
fi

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
  # a row that cannot be placed fails, waived or not
  if ! printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" | locate; then
    survived=$((survived + 1))
    continue
  fi
  if grep -qE "^$id\s" "$waivers" 2>/dev/null; then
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
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$copy/$file" "$line" "$old" "$new" "$copy/$file" | locate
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
