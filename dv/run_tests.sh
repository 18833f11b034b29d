#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : unit and top-level regression with known issues
# =============================================================================
set -u
build=$1
shift
units="$*"
jobs=${RUN_JOBS:-$(nproc)}
known_file=dv/tests/known_issues.txt
list="$build/regress.list"
mkdir -p "$build"
: > "$list"

# One line per run: name, executable, log, plusargs
for unit in $units; do
  for seed in $(cat "dv/unit/$unit/seeds" 2>/dev/null || echo 1); do
    echo "unit.$unit.s$seed $build/unit/$unit/Vtb $build/unit/$unit/seed$seed.log +verilator+seed+$seed +seed=$seed" >> "$list"
  done

  # Named tests of a unit testbench run on their own, outside the mutant runs
  if [ -f "dv/unit/$unit/tests" ]; then
    while read -r test seeds; do
      case "$test" in ""|\#*) continue ;; esac
      for seed in $seeds; do
        echo "unit.$unit.$test.s$seed $build/unit/$unit/Vtb $build/unit/$unit/$test.s$seed.log +verilator+seed+$seed +seed=$seed +TEST=$test" >> "$list"
      done
    done < "dv/unit/$unit/tests"
  fi
done
if [ "${UNIT_ONLY:-0}" != 1 ] && [ -f dv/tests/top_tests.txt ]; then
  while read -r test seeds; do
    case "$test" in ""|\#*) continue ;; esac
    for seed in $seeds; do
      echo "top.$test.s$seed $build/top/Vtb $build/top/$test.s$seed.log +verilator+seed+$seed +seed=$seed +TEST=$test" >> "$list"
    done
  done < dv/tests/top_tests.txt
fi
if [ "${UNIT_ONLY:-0}" != 1 ] && [ -f dv/tests/top_tests_b.txt ]; then
  while read -r test seeds; do
    case "$test" in ""|\#*) continue ;; esac
    for seed in $seeds; do
      echo "top_b.$test.s$seed $build/top_b/Vtb $build/top_b/$test.s$seed.log +verilator+seed+$seed +seed=$seed +TEST=$test" >> "$list"
    done
  done < dv/tests/top_tests_b.txt
fi

run_one() {
  local name=$1 exe=$2 log=$3
  shift 3

  # Wait for the testbench when make builds it alongside the runs
  if [ -n "${BUILDS_DONE:-}" ]; then
    local ready
    ready=$(dirname "$exe")/ready
    while [ ! -e "$ready" ] && [ ! -e "$BUILDS_DONE" ]; do sleep 5; done
    if [ ! -e "$ready" ]; then
      mkdir -p "$(dirname "$log")"
      echo "testbench $exe not built" > "$log"
      echo 0 > "$log.ok"
      return
    fi
  fi

  if [ ! -x "$exe" ]; then
    mkdir -p "$(dirname "$log")"
    echo "missing executable $exe" > "$log"
    echo 0 > "$log.ok"
    return
  fi
  local coverage=()
  rm -f "$log.dat"
  [ "${COVERAGE:-0}" = 1 ] && coverage=(+verilator+coverage+file+"$log.dat")
  local start=$SECONDS TIMEFORMAT='%3U %3S'
  { time timeout 1200 "$exe" +verilator+rand+reset+2 "${coverage[@]}" "$@" > "$log" 2>&1; } 2> "$log.cpu"
  local rc=$?
  echo $((SECONDS - start)) > "$log.time"
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then echo 1 > "$log.ok"; else echo 0 > "$log.ok"; fi
}
# A run starts as soon as its testbench is built, so a slow build holds back
# only its own runs. Runs keep list order among those that can start.
testbench_ready() {
  [ -z "${BUILDS_DONE:-}" ] || [ -e "$(dirname "$1")/ready" ] || [ -e "$BUILDS_DONE" ]
}
mapfile -t pending < "$list"
while [ ${#pending[@]} -gt 0 ]; do
  if [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; then
    wait -n
    continue
  fi
  pick=-1
  for i in "${!pending[@]}"; do
    read -r _ exe _ <<< "${pending[$i]}"
    if testbench_ready "$exe"; then
      pick=$i
      break
    fi
  done
  if [ $pick -lt 0 ]; then
    sleep 2
    continue
  fi
  # shellcheck disable=SC2086
  run_one ${pending[$pick]} &
  unset "pending[$pick]"
  pending=("${pending[@]}")
done
wait

passed=0
failed=0
known=0
failures=""
while read -r name exe log args; do
  ok=$(cat "$log.ok" 2>/dev/null || echo 0)
  known_here=0
  [ -f "$known_file" ] && grep -qE "^$name( |$)" "$known_file" && known_here=1
  if [ "$ok" = 1 ]; then
    passed=$((passed + 1))
    echo "PASS $name"
    [ $known_here = 1 ] && echo "  note: $name passes but is listed in $known_file"
  elif [ $known_here = 1 ]; then
    known=$((known + 1))
    echo "KNOWN-ISSUE $name (log $log)"
  else
    failed=$((failed + 1))
    failures="$failures $name"
    echo "FAIL $name (log $log)"
    tail -8 "$log" | sed 's/^/  | /'
  fi
  grep -h '^MEASURE' "$log" 2>/dev/null | sed "s/^/  /"
done < "$list"

echo "Known issues: $known failing tests listed in $known_file"
[ -n "$failures" ] && echo "Unexpected failures:$failures"
echo "Summary: $passed passed, $failed failed"
[ $failed -eq 0 ] && [ $((passed + known)) -gt 0 ]
