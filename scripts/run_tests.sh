#!/usr/bin/env bash
# Run each line of a test list against a built simulator and count the results.
# Usage: run_tests.sh SIM_BINARY TEST_LIST LOG_DIR
# A test named in dv/tests/known_failures.txt (as SUITE:TEST, SUITE being the
# test list's folder name) still runs; its failure is reported with its reason
# and does not fail the suite.
set -u
sim="$1"
list="$2"
logs="$3"
suite="$(basename "$(dirname "$list")")"
[ "$suite" = "tests" ] && suite=top
known_file="$(dirname "$0")/../dv/tests/known_failures.txt"
mkdir -p "$logs"
passed=0
failed=0
known=0
while read -r name args; do
  case "$name" in ''|'#'*) continue ;; esac
  log="$logs/$name.log"
  reason=""
  if [ -f "$known_file" ]; then
    reason="$(grep -E "^${suite}:${name}[[:space:]]" "$known_file" | cut -d' ' -f2- || true)"
  fi
  # A coverage build writes one data file per test into COV_DIR
  cov=""
  [ -n "${COV_DIR:-}" ] && mkdir -p "$COV_DIR" && cov="+verilator+coverage+file+$COV_DIR/$name.dat"
  # shellcheck disable=SC2086
  if timeout 1200 "$sim" +verilator+rand+reset+2 +TEST="$name" $args $cov >"$log" 2>&1 \
      && grep -q '^TEST PASSED' "$log" \
      && ! grep -qE '^(TEST FAILED|%Error)|Assertion failed' "$log"; then
    passed=$((passed + 1))
    echo "PASS $name${reason:+ (listed as a known failure, now passing)}"
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    echo "KNOWN FAILURE $name: $reason"
  else
    failed=$((failed + 1))
    echo "FAIL $name (see $log)"
    tail -n 5 "$log" | sed 's/^/    /'
  fi
done <"$list"
[ "$known" -eq 0 ] || echo "$known known failures, listed in dv/tests/known_failures.txt"
echo "$passed $failed $known" >"$logs/summary"
echo "$suite: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
