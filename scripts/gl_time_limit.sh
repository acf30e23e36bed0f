# Sourced first by the gate-level scripts, with check, unit and default_limit set: the calling script
# runs again as a child of timeout, which stops the child's process group after GL_TIME_LIMIT seconds,
# so a hung build or simulation fails with its own line instead of holding the machine.
limit=${GL_TIME_LIMIT:-$default_limit}
if ! [[ $limit =~ ^[0-9]+$ ]] || [ "$limit" -eq 0 ]; then
  echo "FAIL $check $unit: GL_TIME_LIMIT=$limit is not a number of seconds"
  exit 1
fi
if [ -z "${GL_TIME_LIMITED:-}" ]; then
  started=$SECONDS
  GL_TIME_LIMITED=1 timeout --kill-after=60 "$limit" "$BASH" "$0" "$@" &
  timer=$!

  # timeout leads a process group of its own, which a Ctrl-C at the terminal does not reach, so a
  # signal to this shell is passed on to it by hand
  trap 'kill -TERM $timer 2>/dev/null; wait $timer; kill -KILL -- -$timer 2>/dev/null
        echo "FAIL $check $unit: stopped by a signal"; exit 1' INT TERM HUP
  wait $timer
  status=$?
  trap - INT TERM HUP

  # A time-out ends in 124, or in 137 when it needed SIGKILL (137 before the limit is another kill).
  # timeout waits for its own child only, so what is left of its process group is killed here.
  if [ $status -eq 124 ] || { [ $status -eq 137 ] && [ $((SECONDS - started)) -ge "$limit" ]; }; then
    kill -KILL -- -$timer 2>/dev/null
    echo "FAIL $check $unit: wall-clock limit of $limit s reached (GL_TIME_LIMIT)"
    exit 1
  fi
  if [ $status -gt 128 ]; then
    kill -KILL -- -$timer 2>/dev/null
    echo "FAIL $check $unit: stopped by signal $((status - 128))"
    exit 1
  fi
  exit $status
fi
