#!/usr/bin/env bash
# =============================================================================
# run.sh : run the mutant table against each mutant's unit test
# =============================================================================
set -u
build=${1:-build}/mutants
units=$(grep -v '^#' dv/mutants/units.txt | tr '\n' ' ')
mkdir -p "$build"
root=$(pwd)
killed=0
survived=0
waived=0
errors=0
summary="$build/summary.tsv"
printf 'id\tunit\tresult\n' > "$summary"

run_mutant() {
  local id=$1 unit=$2 folder="$build/$1"
  python3 dv/mutants/mutate.py apply "$id" "$folder" > "$folder.apply.log" 2>&1 || { echo "gone"; return; }
  ln -sfn "$root/dv" "$folder/dv"
  (cd "$folder" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -O2 -CFLAGS -O1 \
      -f dv/unit/"$unit"/files.f $(cat dv/unit/"$unit"/vflags 2>/dev/null) \
      --top-module tb_"$unit" -Mdir obj -o ../Vtb > build.log 2>&1) || { echo "build-error"; return; }
  for seed in $(cat "dv/unit/$unit/seeds" 2>/dev/null || echo 1); do
    timeout 600 "$folder/Vtb" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
      > "$folder/seed$seed.log" 2>&1
    local rc=$?
    if [ $rc -eq 124 ]; then echo "timeout"; return; fi
    if [ $rc -ne 0 ] || ! grep -q '^TEST PASSED' "$folder/seed$seed.log"; then echo "killed"; return; fi
  done
  echo "survived"
}

while IFS=$'\t' read -r id file line kind old new test; do
  [ "$id" = id ] && continue
  unit=${test#unit.}
  case " $units " in *" $unit "*) ;; *) continue ;; esac
  result=$(run_mutant "$id" "$unit")
  if [ "$result" = survived ] && grep -q "^$id	" dv/mutants/waivers.tsv 2>/dev/null; then
    result=waived
  fi
  case $result in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *) errors=$((errors + 1)) ;;
  esac
  printf '%s\t%s\t%s\n' "$id" "$unit" "$result" | tee -a "$summary"
done < dv/mutants/mutants.tsv

echo "Mutants: $killed killed, $survived survived, $waived waived, $errors not run"
[ "$survived" -eq 0 ] && [ "$errors" -eq 0 ] && [ $((killed + waived)) -gt 0 ]
