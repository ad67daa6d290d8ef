#!/usr/bin/env bash
# simulator front end: sim.sh [--lib LIB.so]... [--random-start SEED --random-start-module M]
# [other simulator arguments]; the rest is passed through unchanged
set -euo pipefail
args=()
while [ $# -gt 0 ]; do
  case "$1" in
    --lib) args+=(-sv_lib "${2%.so}"); shift 2 ;;
    --random-start) args+=("--two-state=random:$2"); shift 2 ;;
    --random-start-module) args+=(--two-state-module "$2"); shift 2 ;;
    *) args+=("$1"); shift ;;
  esac
done
exec poppy sim "${args[@]}"
