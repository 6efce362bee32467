# CW_TESTS, when set, names the tests that a unit script runs, and a bench none of whose tests is
# named is not built. A name that the script does not know stops it, so that a mistyped name in the
# mutant table cannot pass for a kill. CW_TESTS_CHECK stops the script after that check.
select_init() {
  local name
  for name in ${CW_TESTS:-}; do
    if [[ " $* " != *" $name "* ]]; then
      echo "unknown test $name in CW_TESTS, known: $*" >&2
      exit 2
    fi
  done
  if [ -n "${CW_TESTS_CHECK:-}" ]; then
    echo "tests known: ${CW_TESTS:-all}"
    exit 0
  fi
}

# true when one of the named tests is to run
selected() {
  local name
  [ -z "${CW_TESTS:-}" ] && return 0
  for name; do
    [[ " $CW_TESTS " == *" $name "* ]] && return 0
  done
  return 1
}
