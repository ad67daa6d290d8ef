#!/usr/bin/env bash
set -uo pipefail

unit=""; netlist=""; work=""; netlist_top=""; within=""; reset=""; hints=""; budget=3600; threads=3
rtl_list=rtl/frs.f
blackboxes=(); params=()
while [ $# -gt 0 ]; do
  case "$1" in
    --unit) unit=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --netlist-top) netlist_top=$2; shift 2 ;;
    --within) within=$2; shift 2 ;;
    --rtl) rtl_list=$2; shift 2 ;;
    --work) work=$2; shift 2 ;;
    --blackbox) blackboxes+=("$2"); shift 2 ;;
    --reset) reset=$2; shift 2 ;;
    --hints) hints=$2; shift 2 ;;
    -G) params+=("$2"); shift 2 ;;
    --budget) budget=$2; shift 2 ;;
    --threads) threads=$2; shift 2 ;;
    *) echo "usage: equiv_unit.sh --unit U --netlist NET.v --work DIR [--netlist-top M | --within M]" \
            "[--blackbox M].. [--reset NAME=LEVEL] [--hints DIR] [-G NAME=VALUE].." \
            "[--budget S] [--threads N] [--rtl LIST.f]" >&2
       exit 2 ;;
  esac
done
root=$(cd "$(dirname "$0")/.." && pwd)

# one line for the summary, and exit 0 only on a proof
netlist_top=${netlist_top:-$unit}
label=$unit
if [ ${#params[@]} -gt 0 ]; then
  label="$unit($(IFS=,; echo "${params[*]}"))"
fi

fail() {
  echo "RESULT $label $netlist FAIL ($1) ${2:-0} s"
  exit 1
}

[ -n "$unit" ] && [ -n "$netlist" ] && [ -n "$work" ] || fail "missing --unit, --netlist or --work"
[ -f "$netlist" ] || fail "no netlist $netlist"
[ -n "${SIGNOFF_LIBS:-}" ] || fail "SIGNOFF_LIBS is empty"
for lib in $SIGNOFF_LIBS; do
  [ -f "$lib" ] || fail "no liberty file $lib"
done
netlist=$(realpath "$netlist")
if [ -n "$hints" ]; then
  [ -f "$hints/ladder.txt" ] || fail "no stages in $hints"
  hints=$(realpath "$hints")
fi

# the checker refuses links and inputs in its own folder
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)

lib_args=(); lib_list=""
for lib in $SIGNOFF_LIBS; do
  lib_args+=(--lib "$lib")
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
box_args=()
for box in "${blackboxes[@]}"; do box_args+=(--blackbox "$box"); done
param_args=()
for p in "${params[@]}"; do param_args+=(-G "$p"); done

# reference from the RTL
cd "$root"
if ! gatesyn ref --top "$unit" "${lib_args[@]}" "${box_args[@]}" "${param_args[@]}" \
     -D FRS_MACROS -I rtl -f "$rtl_list" rtl/frs_ram_macro.v \
     -o "$work/in/ref.v" --findings "$work/in/ref.findings" > "$work/ref.log" 2>&1; then
  fail "reference not written, see $work/ref.log"
fi

# The unit's part of the netlist, with the other units left to the boxes. A
# module kept below another is found by the ports of the reference, because
# synthesis names each set of parameters with a hash of its own.
split_args=(--top "$netlist_top")
if [ -n "$within" ]; then
  split_args=(--top "$unit" --within "$within" --ports "$work/in/ref.v")
fi
for box in "${blackboxes[@]}"; do split_args+=(--stop "$box"); done
if [ ${#blackboxes[@]} -gt 0 ]; then
  split_args+=(--boxes "$work/in/ref.v.boxes")
fi
if ! python3 "$root/dv/gls/netlist_unit.py" "$netlist" "${split_args[@]}" \
     --unread "$work/in/unread.txt" -o "$work/in/net.v" > "$work/split.log" 2>&1; then
  fail "unit not found in the netlist, or an undriven output is read, see $work/split.log"
fi
[ -z "$within" ] || netlist_top=$unit

# Output bits that lost their driver in layout because no instance reads them
# are held at 0 by one wrapper around both designs, and left out of the proof.
unread=$(grep -c . "$work/in/unread.txt")
golden_top=$unit
if [ "$unread" -gt 0 ]; then
  [ "$netlist_top" = "$unit" ] || fail "unread outputs of $netlist_top, which is not named $unit"
  python3 "$root/dv/gls/unread_wrapper.py" --ref "$work/in/ref.v" --top "$unit" \
    --unread "$work/in/unread.txt" -o "$work/in/ctx.v" >> "$work/split.log" 2>&1 \
    || fail "no wrapper for the unread outputs, see $work/split.log"
  golden_top=${unit}__ctx
  netlist_top=${unit}__ctx
  label="$label, $unread unread output bits held at 0"
fi

# an x of the RTL (reads past the end of an array) may take any value
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.findings"; then
  golden_x=dont_care
fi

# Without a reset the proof covers every power-up state. A unit whose state
# codes were changed by synthesis needs one and is proved after it.
reset_line=""
if [ -n "$reset" ]; then
  reset_line="reset: {${reset%%=*}: ${reset#*=}}\nreset_cycles: 1"
fi

# a module of logic alone has no clock
clock_line="clock: ['clk']"
if ! grep -qE '^ *input +clk *;' "$work/in/ref.v"; then
  clock_line=""
fi

hint_line=""
if [ -n "$hints" ]; then
  cp -rl "$hints" "$work/in/st" 2>/dev/null || cp -r "$hints" "$work/in/st" || fail "stages not copied"
  hint_line="hints: ['in/st']"
fi

sed -e "s|@GOLDEN_TOP@|$golden_top|" -e "s|@NETLIST_TOP@|$netlist_top|" -e "s|@LIBERTY@|$lib_list|" \
    -e "s|@GOLDEN_X@|$golden_x|" -e "s|@CLOCK@|$clock_line|" -e "s|@RESET@|$reset_line|" -e "s|@HINTS@|$hint_line|" \
    -e "s|@BUDGET@|$budget|" -e "s|@THREADS@|$threads|" \
    "$root/tools/equiv_job.yaml.in" > "$work/job.yaml"
if [ "$unread" -gt 0 ]; then
  sed -i -e "s|'in/ref.v', 'in/ref.v.boxes'|'in/ref.v', 'in/ctx.v', 'in/ref.v.boxes'|" \
         -e "s|'in/net.v', 'in/ref.v.boxes'|'in/net.v', 'in/ctx.v', 'in/ref.v.boxes'|" "$work/job.yaml"
  [ "$(grep -c "in/ctx.v" "$work/job.yaml")" = 2 ] || fail "wrapper not named in the job"
fi

cd "$work"
start=$(date +%s)
eqcheck --config job.yaml > eqcheck.out 2>&1
rc=$?
seconds=$(( $(date +%s) - start ))
verdict=$(grep -o 'Verdict: .*' eqcheck.out | tail -1 | cut -c1-160)
case $rc in
  0) grep -q 'Verdict: EQUIVALENT' eqcheck.out || fail "exit 0 without a verdict line" "$seconds"
     echo "RESULT $label $netlist PROVED (golden_x $golden_x${reset:+, after reset $reset}) $seconds s" ;;
  1) fail "not equivalent: $verdict" "$seconds" ;;
  2) fail "undecided: $verdict" "$seconds" ;;
  *) fail "exit $rc: ${verdict:-see $work/eqcheck.out}" "$seconds" ;;
esac
