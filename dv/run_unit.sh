#!/usr/bin/env bash
# =============================================================================
# run_unit.sh : run one unit testbench over its seeds
# =============================================================================
set -u
unit=$1
build=${2:-build}
seeds=$(cat "dv/unit/$unit/seeds" 2>/dev/null || echo 1)
status=0
for seed in $seeds; do
  log="$build/unit/$unit/seed$seed.log"
  timeout 600 "$build/unit/$unit/Vtb" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "PASS unit $unit seed $seed"
  else
    echo "FAIL unit $unit seed $seed (exit $rc, log $log)"
    tail -5 "$log"
    status=1
  fi
done
exit $status
