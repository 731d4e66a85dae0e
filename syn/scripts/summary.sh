#!/usr/bin/env bash
# ============================================================================
# summary.sh  Table of synthesis and timing results
# ============================================================================
# Usage: summary.sh BUILD[/UNIT]...
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
missing=0

printf '%-22s %8s %8s %7s %7s  %-34s %s\n' design cells "area um2" flops macros \
  "worst setup WC (clock group ps)" \
  "worst hold BC (ps)"
for design in "$@"; do
  name=epm_${design/\//_}
  report=$root/build/syn/timing/$name.txt
  if [ ! -s "$report" ]; then
    printf '%-22s %s\n' "$name" "FAIL no timing report"
    missing=1
    continue
  fi
  awk -v name="$name" '
    $1 == "cells"  { cells = $2 }
    $1 == "flops"  { flops = $2 }
    $1 == "macros" { macros = $2 }
    $1 == "area_um2" { area = $2 }
    $1 == "setup" && $5 ~ /^-?[0-9]+$/ && (setup == "" || $5 + 0 < setup_ps) {
      setup_ps = $5 + 0; setup = $3 " " $4 " " $5
    }
    $1 == "hold" && $5 ~ /^-?[0-9]+$/ && (hold == "" || $5 + 0 < hold_ps) {
      hold_ps = $5 + 0; hold = $3 " " $4 " " $5
    }
    END {
      if (setup == "") setup = "no constrained path"
      if (hold == "") hold = "no constrained path"
      printf "%-22s %8s %8s %7s %7s  %-34s %s\n", name, cells, area, flops, macros, setup, hold
    }' "$report"
done

exit $missing
