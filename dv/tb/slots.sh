# job slots for the test loops of the suites, sourced by their scripts
#
# Under make -j the jobs take their slots from make's jobserver: the first job takes the slot that
# make gave the script, every further one reads a token, which it writes back when it ends. Outside
# make at most SLOTS jobs run at a time.

slots_init() {
  slots_limit=${1:-1}
  slots_fd=
  slots_implicit=
  if [[ " ${MAKEFLAGS:-} " =~ \ --jobserver-auth=fifo:([^ ]+) ]] && [ -p "${BASH_REMATCH[1]}" ]; then
    exec {slots_fd}<>"${BASH_REMATCH[1]}"
  fi
}

# runs the command in the background once a slot is free
slots_start() {
  local token
  while true; do
    if [ -z "$slots_fd" ]; then
      if [ "$(jobs -rp | wc -l)" -lt "$slots_limit" ]; then
        "$@" &
        return
      fi
      wait -n
      continue
    fi
    if [ -z "$slots_implicit" ] || ! kill -0 "$slots_implicit" 2>/dev/null; then
      "$@" &
      slots_implicit=$!
      return
    fi
    if IFS= read -r -N 1 -t 1 -u "$slots_fd" token; then
      (
        "$@"
        printf '%s' "$token" >&"$slots_fd"
      ) &
      return
    fi
  done
}

slots_wait() {
  wait
}
