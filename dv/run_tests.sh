#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : unit and top-level regression with known issues
# =============================================================================
set -u
build=$1
shift
units="$*"
known_file=dv/tests/known_issues.txt
passed=0
failed=0
known=0
failures=""

is_known() {
  [ -f "$known_file" ] && grep -qE "^$1( |$)" "$known_file"
}

record() {
  local name=$1 ok=$2 log=$3
  if [ "$ok" = 1 ]; then
    passed=$((passed + 1))
    echo "PASS $name"
    if is_known "$name"; then echo "  note: $name passes but is listed in $known_file"; fi
  elif is_known "$name"; then
    known=$((known + 1))
    echo "KNOWN-ISSUE $name (log $log)"
  else
    failed=$((failed + 1))
    failures="$failures $name"
    echo "FAIL $name (log $log)"
    tail -8 "$log" | sed 's/^/  | /'
  fi
}

run_one() {
  local exe=$1 log=$2
  shift 2
  timeout 900 "$exe" +verilator+rand+reset+2 "$@" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then echo 1; else echo 0; fi
}

# Unit tests
for unit in $units; do
  exe="$build/unit/$unit/Vtb"
  for seed in $(cat "dv/unit/$unit/seeds" 2>/dev/null || echo 1); do
    name="unit.$unit.s$seed"
    log="$build/unit/$unit/seed$seed.log"
    if [ -x "$exe" ]; then
      ok=$(run_one "$exe" "$log" +verilator+seed+"$seed" +seed="$seed")
    else
      echo "missing executable $exe" > "$log"
      ok=0
    fi
    record "$name" "$ok" "$log"
  done
done

# Top-level tests
if [ -f dv/tests/top_tests.txt ]; then
  exe="$build/top/Vtb"
  while read -r test seeds; do
    case "$test" in ""|\#*) continue ;; esac
    for seed in $seeds; do
      name="top.$test.s$seed"
      log="$build/top/$test.s$seed.log"
      if [ -x "$exe" ]; then
        ok=$(run_one "$exe" "$log" +verilator+seed+"$seed" +seed="$seed" +TEST="$test")
        grep -h '^MEASURE' "$log" 2>/dev/null | sed "s/^/  $test: /"
      else
        echo "missing executable $exe" > "$log"
        ok=0
      fi
      record "$name" "$ok" "$log"
    done
  done < dv/tests/top_tests.txt
fi

echo "Known issues: $known failing tests listed in $known_file"
[ -n "$failures" ] && echo "Unexpected failures:$failures"
echo "Summary: $passed passed, $failed failed"
[ $failed -eq 0 ] && [ $((passed + known)) -gt 0 ]
