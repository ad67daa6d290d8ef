#!/usr/bin/env bash
# simulator front end: sim.sh [--lib LIB.so]... [other simulator arguments]
# every argument other than --lib is passed through unchanged
set -euo pipefail
args=()
while [ $# -gt 0 ]; do
  case "$1" in
    --lib) args+=(-sv_lib "${2%.so}"); shift 2 ;;
    *) args+=("$1"); shift ;;
  esac
done
exec poppy sim "${args[@]}"
