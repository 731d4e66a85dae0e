#!/usr/bin/env bash
# ============================================================================
# run_test.sh  Build and run one test, write its result
# ============================================================================
# Usage: run_test.sh NAME XFAIL LIMIT_SECONDS BUILD_COMMAND RUN_COMMAND
set -u
name=$1 xfail=$2 limit=$3 build_cmd=$4 run_cmd=$5
results=${RESULTS:-build/results}
log=$results/$name.log
result=$results/$name.result
mkdir -p "$results"

verdict() {
  local outcome=$1 detail=$2
  if [ -n "$xfail" ]; then
    [ "$outcome" = PASS ] && outcome=XPASS || outcome=XFAIL
  fi
  echo "$outcome $detail" > "$result"
  printf '%-6s %s %s\n' "$outcome" "$name" "$detail"
}

if [ -n "$build_cmd" ]; then
  if ! $build_cmd > "$results/$name.build.log" 2>&1; then
    verdict FAIL "(build failed, see $results/$name.build.log)"
    exit 0
  fi
fi

start=$(date +%s)
timeout "$limit" $run_cmd > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

if [ $status -eq 124 ]; then
  verdict FAIL "(wall-clock limit of ${limit}s reached)"
elif [ $status -ne 0 ]; then
  verdict FAIL "(exit $status, see $log)"
elif ! grep -q '^TEST PASSED' "$log"; then
  verdict FAIL "(no TEST PASSED line, see $log)"
else
  verdict PASS "(${seconds}s)"
fi
exit 0
