#!/usr/bin/env bash
# ============================================================================
# run_test.sh  Run one built test, write its result
# ============================================================================
# Usage: run_test.sh NAME XFAIL LIMIT_SECONDS BUILD_LOG RUN_COMMAND
set -u
name=$1 xfail=$2 limit=$3 build_log=$4 run_cmd=$5
results=${RESULTS:-build/results}
log=$results/$name.log
result=$results/$name.result
mkdir -p "$results"
rm -f "$result" "$results/$name.dat"

# A known failure still fails when it cannot be built or run to its end
verdict() {
  local outcome=$1 detail=$2 hard=${3:-}
  if [ -n "$xfail" ] && [ -z "$hard" ]; then
    [ "$outcome" = PASS ] && outcome=XPASS || outcome=XFAIL
  fi
  echo "$outcome $detail" > "$result"
  printf '%-6s %s %s\n' "$outcome" "$name" "$detail"
}

binary=${run_cmd%% *}
if [ ! -x "$binary" ]; then
  verdict FAIL "(build failed, see $build_log)" hard
  exit 0
fi

# The CPU time is that of the run and every process it started
start=$(date +%s)
TIMEFORMAT='%U %S'
{ time timeout "$limit" $run_cmd > "$log" 2>&1; } 2> "$results/$name.cpu"
status=$?
seconds=$(( $(date +%s) - start ))
cpu=$(awk '{ printf "%.0f", $1 + $2 }' "$results/$name.cpu")
rm -f "$results/$name.cpu"
timing="${seconds}s, ${cpu} CPU-s"

if [ $status -eq 124 ]; then
  verdict FAIL "(wall-clock limit of ${limit}s reached)" hard
elif [ $status -ne 0 ]; then
  verdict FAIL "(exit $status after $timing, see $log)"
elif ! grep -q '^TEST PASSED' "$log"; then
  verdict FAIL "(no TEST PASSED line after $timing, see $log)"
else
  verdict PASS "($timing)"
fi
exit 0
