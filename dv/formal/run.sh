#!/usr/bin/env bash
set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "$here/../.." && pwd)"
# usage: run.sh [BUILD_DIR [SBY_NAME [TASK...]]], every task of every .sby file by default
build="$(realpath -m "${1:-$root/build/formal}")"
only_job="${2:-}"
only_tasks="${*:3}"
limit="${FORMAL_TIME_LIMIT:-900}"
mkdir -p "$build"
# abc can hang when TMPDIR is a long path
export TMPDIR="${TMPDIR:-/tmp}"

status=0
failed=0
timed_out=0
# a property listed in known_issues.txt (job, task, property, reason) that fails is reported and
# does not fail the run; it must still fail, so a listed property that passes fails the run
known_file="$here/known_issues.txt"
for tool in sby yosys yosys-abc yices-smt2; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: $tool not found"
    status=1
  fi
done
if [ "$status" -ne 0 ]; then
  exit 1
fi

# sby resolves [files] against the working directory
cd "$here"
if [ -n "$only_job" ] && [ ! -f "$only_job.sby" ]; then
  echo "formal: no $only_job.sby in $here"
  exit 1
fi
for sby_file in *.sby; do
  job="${sby_file%.sby}"
  if [ -n "$only_job" ] && [ "$job" != "$only_job" ]; then
    continue
  fi
  prefix="$build/$job"
  tasks="$(sby --dumptasks "$sby_file")"
  # only this job's own folders, because one job's name can begin another's (cw_gate, cw_gate_record)
  rm -rf "$prefix"
  for task in $tasks; do
    rm -rf "${prefix}_$task"
  done
  if [ -n "$only_tasks" ]; then
    for task in $only_tasks; do
      if ! grep -qx "$task" <<<"$tasks"; then
        echo "$job: no task $task"
        exit 1
      fi
    done
    tasks="$only_tasks"
  fi

  timeout "$limit" sby -f --prefix "$prefix" "$sby_file" $tasks >"$build/$job.log" 2>&1
  rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "$job: stopped after $limit s, see $build/$job.log"
    status=1
    timed_out=1
  fi

  # one line per property
  declare -A known_failed=()
  declare -A other_failed=()
  while IFS=, read -r _ task mode _ name _ kind result trace depth; do
    [ "$task" = "task_name" ] && continue
    depth="${depth:-0}"
    name="${name#*.}"
    known="$(awk -v j="$job" -v t="$task" -v p="$name" '$1 == j && $2 == t && $3 == p' \
      "$known_file" 2>/dev/null)"
    if [ -n "$known" ]; then
      if [ "$kind:$result" = ASSERT:FAIL ]; then
        printf '%s %-14s %-22s %s\n' "$job" "$task" "$name" \
          "FAILED at step $depth, trace $trace (known issue)"
        known_failed[$task]=1
      else
        printf '%s %-14s %-22s %s\n' "$job" "$task" "$name" \
          "$result, listed as a known failure in known_issues.txt"
        status=1
      fi
      continue
    fi
    case "$kind:$result" in
      ASSERT:PASS)
        if [ "$mode" = "prove" ]; then
          line="proved"
        else
          # abc bmc3 leaves the depth out of the status, so the task's own depth is named
          if [ "$depth" = 0 ]; then
            depth="$(sed -n "s/^$task: *depth *//p" "$sby_file" | head -n 1)"
          fi
          line="passed to depth ${depth:?no depth for $task}"
        fi
        ;;
      ASSERT:FAIL)
        line="FAILED at step $depth, trace $trace"
        status=1
        failed=1
        other_failed[$task]=1
        ;;
      COVER:PASS)
        line="reached at step $depth"
        ;;
      COVER:FAIL)
        line="UNREACHED within depth $depth"
        status=1
        ;;
      *)
        line="UNDECIDED ($result)"
        status=1
        ;;
    esac
    printf '%s %-14s %-22s %s\n' "$job" "$task" "$name" "$line"
  done < <(sby --prefix "$prefix" --statusfmt csv --latest "$sby_file" 2>/dev/null | sort -t, -k2,2 -k5,5)

  # one line per task, from the status file each task leaves behind
  for task in $tasks; do
    result="$(cd "${prefix}_$task" 2>/dev/null && ls PASS FAIL ERROR TIMEOUT UNKNOWN 2>/dev/null | head -n 1)"
    engine="$(sed -n "/^\[engines\]/,/^\[/s/^$task: *//p" "$sby_file" | head -n 1)"
    if [ "$result" = FAIL ] && [ -n "${known_failed[$task]:-}" ] &&
      [ -z "${other_failed[$task]:-}" ]; then
      echo "$job $task: FAIL, known issue only ($engine)"
      continue
    fi
    echo "$job $task: ${result:-NO RESULT} ($engine)"
    if [ "$result" != "PASS" ]; then
      status=1
    fi
  done
done

# a run stopped by the time limit exits with 124 unless a property failed, so a mutant
# run does not count the time-out as a kill
if [ "$timed_out" -ne 0 ] && [ "$failed" -eq 0 ]; then
  exit 124
fi
exit $status
