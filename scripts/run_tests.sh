#!/usr/bin/env bash
# Run each line of a test list against a built simulator and count the results.
# Usage: run_tests.sh SIM_BINARY TEST_LIST LOG_DIR
set -u
sim="$1"
list="$2"
logs="$3"
mkdir -p "$logs"
passed=0
failed=0
failures=()
while read -r name args; do
  case "$name" in ''|'#'*) continue ;; esac
  log="$logs/$name.log"
  # shellcheck disable=SC2086
  if timeout 1200 "$sim" +verilator+rand+reset+2 +TEST="$name" $args >"$log" 2>&1 \
      && grep -q '^TEST PASSED' "$log" && ! grep -qE '^(TEST FAILED|%Error|.*Assertion failed)' "$log"; then
    passed=$((passed + 1))
    echo "PASS $name"
  else
    failed=$((failed + 1))
    failures+=("$name")
    echo "FAIL $name (see $log)"
    tail -n 5 "$log" | sed 's/^/    /'
  fi
done <"$list"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
