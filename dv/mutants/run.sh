#!/usr/bin/env bash
# =============================================================================
# run.sh : run the mutant table against each mutant's unit test
# =============================================================================
set -u
build=${1:-build}/mutants
jobs=${2:-4}
units=$(grep -v '^#' dv/mutants/units.txt | tr '\n' ' ')
root=$(pwd)
mkdir -p "$build"

# Mutant builds take the flags of the coverage builds and share their ccache.
# A mutant differs from its unit test in one line, so most of its C++ is
# found there.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR="$root/${1:-build}/ccache"
  export CCACHE_NOHASHDIR=1 CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# One mutant: apply to a copy of rtl/, build its unit test, run every seed.
# A build error or a wall-clock time-out is not a kill.
run_mutant() {
  local id=$1 unit=$2 folder="$build/$1" result=survived TIMEFORMAT='%3U %3S'
  if ! python3 dv/mutants/mutate.py apply "$id" "$folder" > "$folder.apply.log" 2>&1; then
    result=gone
  else
    ln -sfn "$root/dv" "$folder/dv"
    # The unit test is built by the Makefile's own rule, inside the copy
    if ! { time make -s -C "$folder" -f "$root/Makefile" BUILD=. COVERAGE=1 JOBS=2 "unit/$unit/Vtb" \
        > "$folder/build.log" 2>&1; } 2> "$folder.build.cpu"; then
      result=build-error
    else
      for seed in $(cat "dv/unit/$unit/seeds" 2>/dev/null || echo 1); do
        { time timeout 600 "$folder/unit/$unit/Vtb" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
          +verilator+coverage+file+/dev/null \
          > "$folder/seed$seed.log" 2>&1; } 2>> "$folder.run.cpu"
        local rc=$?
        if [ $rc -eq 124 ]; then result=timeout; break; fi
        if [ $rc -ne 0 ] || ! grep -q '^TEST PASSED' "$folder/seed$seed.log"; then
          result="killed(seed $seed)"
          break
        fi
      done
    fi
  fi
  if [ "$result" = survived ] && grep -q "^$id	" dv/mutants/waivers.tsv 2>/dev/null; then
    result=waived
  fi
  printf '%s\t%s\t%s\n' "$id" "$unit" "$result" > "$folder.result"
}

# The first mutant of every unit goes first, then the second of every unit
# and so on, so that later builds of a unit find the first one cached
rm -f "$build"/*.result "$build"/*.cpu
awk -F'\t' '$1 !~ /^(id|#)/ { sub(/\r$/, "", $7); unit = $7; sub(/^unit\./, "", unit);
             print ++rank[unit] "\t" NR "\t" $1 "\t" unit }' dv/mutants/mutants.tsv |
  sort -n -k1,1 -k2,2 > "$build/order.tsv"
while IFS=$'\t' read -r rank row id unit; do
  case " $units " in *" $unit "*) ;; *) continue ;; esac
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_mutant "$id" "$unit" &
done < "$build/order.tsv"
wait

cat "$build"/*.result | sort > "$build/summary.tsv"
cat "$build/summary.tsv"
killed=$(grep -c 'killed' "$build/summary.tsv")
survived=$(grep -c 'survived' "$build/summary.tsv")
waived=$(grep -c 'waived' "$build/summary.tsv")
other=$(grep -cvE 'killed|survived|waived' "$build/summary.tsv")
echo "Mutants: $killed killed, $survived survived, $waived waived, $other not run (build error, time-out or line gone)"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ] && [ $((killed + waived)) -gt 0 ]
