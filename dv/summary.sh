#!/usr/bin/env bash
# ============================================================================
# summary.sh  Count test results and print the closing line
# ============================================================================
# Usage: summary.sh RESULTS_DIR TEST...
set -u
results=$1
shift
passed=0 failed=0 known=0 cpu=0
for name in "$@"; do
  file=$results/$name.result
  if [ ! -f "$file" ]; then
    echo "FAIL   $name (no result)"
    failed=$((failed + 1))
    continue
  fi
  seconds=$(grep -o '[0-9]* CPU-s' "$file" | cut -d' ' -f1)
  cpu=$((cpu + ${seconds:-0}))
  case $(cut -d' ' -f1 "$file") in
    PASS|XPASS) passed=$((passed + 1)) ;;
    XFAIL)      known=$((known + 1)) ;;
    *)          failed=$((failed + 1)); echo "FAIL   $name $(cut -d' ' -f2- "$file")" ;;
  esac
done
echo "known failures (listed in the README): $known"
echo "test runs: $cpu CPU-s in all"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
