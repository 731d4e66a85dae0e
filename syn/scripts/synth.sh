#!/usr/bin/env bash
# ============================================================================
# synth.sh  Synthesize one build or unit and time it
# ============================================================================
# Usage: synth.sh BUILD [UNIT]
set -uo pipefail

build=$1
unit=${2:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/syn
name=epm_${build}${unit:+_$unit}
log=$work/logs/$name.log
report=$work/timing/$name.txt
cores=${SYN_CORES:-2}

# The flow's synthesis rule names two targets, so a jobserver inherited from
# a parallel make would run it twice at once. Each flow run is serial.
unset MAKEFLAGS MFLAGS MAKELEVEL

export TMPDIR=/tmp
mkdir -p "$work/logs" "$work/timing"
rm -f "$report"

flow() {
  make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    EPM_BUILD="$build" EPM_UNIT="$unit" NUM_CORES="$cores" "$@"
}

fail() {
  echo "synth: $name $1, see $log"
  exit 1
}

# ---- Synthesis ----
# SYN_TIMING_ONLY=1 times the netlist of the last synthesis again
results=$(flow print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
netlist=$results/1_2_yosys.v
start=$(date +%s)
if [ "${SYN_TIMING_ONLY:-0}" = 1 ]; then
  [ -s "$netlist" ] || fail "has no netlist to time"
else
  flow synth > "$log" 2>&1 || fail "flow synthesis failed"
fi
minutes=$(( ($(date +%s) - start + 59) / 60 ))
[ -s "$netlist" ] || fail "has no netlist"

# ---- Timing ----
export EPM_DESIGN=$name
export EPM_UNIT=$unit
export EPM_TOP=$(flow print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p')
export EPM_NETLIST=$netlist
export EPM_REPORT=$report
export EPM_SDC=$root/syn/constraints.sdc
export EPM_PRELAYOUT=1
export WC_LIB_FILES=$(flow print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
export BC_LIB_FILES=$(flow print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')

sta -no_splash -exit "$root/syn/scripts/timing.tcl" > "$work/logs/$name.sta.log" 2>&1 ||
  fail "timing run failed"
grep -q '^setup WC ' "$report" 2> /dev/null || fail "has no setup report"
grep -q '^hold BC ' "$report" || fail "has no hold report"
if grep -q '^Error' "$work/logs/$name.sta.log"; then
  fail "timing run reported errors"
fi

# ---- Summary ----
echo "synth: $name (${minutes} min)"
sed -n '/^cells\|^area\|^flops\|^macros\|^setup\|^hold\|^worst/p' "$report" | sed 's/^/  /'
