#!/usr/bin/env bash
# simulator front end: sim.sh [--lib LIB.so]... [--random-start SEED --random-start-module M]
# [other simulator arguments]; the rest is passed through unchanged

# one thread a run (SIM_THREADS overrides it): the test runner fills every core
# with runs, and under that load the simulator's own threads doubled the CPU
# time of a run; a run ends at its 20th error, so that an assertion firing on
# every cycle ends the run instead of the runner's time-out
set -euo pipefail
args=(--threads "${SIM_THREADS:-1}" --build-threads "${SIM_THREADS:-1}" --stop-after-errors 20)
while [ $# -gt 0 ]; do
  case "$1" in
    --lib) args+=(-sv_lib "${2%.so}"); shift 2 ;;
    --random-start) args+=("--two-state=random:$2"); shift 2 ;;
    --random-start-module) args+=(--two-state-module "$2"); shift 2 ;;
    *) args+=("$1"); shift ;;
  esac
done
# a run stopped at the error limit prints no verdict of its bench, so one is
# added here; a refused build stays without one
status=$(mktemp)
rc=0
poppy sim --status "$status" --status-ended "${args[@]}" || rc=$?
if [ "$rc" -ne 0 ] && sed -n 2p "$status" | grep -q '^errors'; then
  echo "TEST FAILED: the simulator stopped at its error limit"
fi
rm -f "$status"
exit "$rc"
