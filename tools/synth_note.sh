#!/usr/bin/env bash
# layout estimate of a synthesis log: synth_note.sh LOG prints
# "period P slack S" (ps) and "latest START END MODULE" from the FLOW-040 and
# FLOW-046 notes, or fails
set -euo pipefail

note() {
  local found
  found=$(grep -F "[$1]" "$2") || { echo "synth_note.sh: no $1 note in $2" >&2; return 1; }
  if [ "$(printf '%s\n' "$found" | wc -l)" -ne 1 ]; then
    echo "synth_note.sh: more than one $1 note in $2" >&2
    return 1
  fi
  printf '%s\n' "$found"
}

result=$(note FLOW-040 "$1")
met='the clock of ([0-9]+) ps is met with ([0-9]+) ps to spare'
missed='the clock of ([0-9]+) ps is missed by ([0-9]+) ps'
if [[ $result =~ $met ]]; then
  echo "period ${BASH_REMATCH[1]} slack ${BASH_REMATCH[2]}"
elif [[ $result =~ $missed ]]; then
  echo "period ${BASH_REMATCH[1]} slack -${BASH_REMATCH[2]}"
else
  echo "synth_note.sh: cannot parse: $result" >&2
  exit 1
fi

latest=$(note FLOW-046 "$1")
ends='the latest path runs from ([^ ]+) to ([^ ,;]+)'
module='in module ([^ ,;]+)'
if [[ $latest =~ $ends ]]; then
  start=${BASH_REMATCH[1]}
  end=${BASH_REMATCH[2]}
  inside=-
  if [[ $latest =~ $module ]]; then
    inside=${BASH_REMATCH[1]}
  fi
  echo "latest $start $end $inside"
else
  echo "synth_note.sh: cannot parse: $latest" >&2
  exit 1
fi
