#!/usr/bin/env bash
# Run each line of a test list against a built simulator and count the results.
# Usage: run_tests.sh SIM_BINARY TEST_LIST LOG_DIR
# TEST_JOBS tests run at once (default 1). A test still running after
# TEST_TIMEOUT seconds (default 1200) is stopped and fails. A test named in
# dv/tests/known_failures.txt (as SUITE:TEST, SUITE being the test list's
# folder name) still runs; its failure is reported with its reason and does
# not fail the suite. Each test writes its coverage data, if the binary
# counts any, to COV_DIR/TEST.dat (LOG_DIR by default).
set -u
sim="$1"
list="$2"
logs="$3"
jobs="${TEST_JOBS:-1}"
limit="${TEST_TIMEOUT:-1200}"
suite="$(basename "$(dirname "$list")")"
[ "$suite" = "tests" ] && suite=top
known_file="$(dirname "$0")/../dv/tests/known_failures.txt"

# READ THE LIST
names=()
declare -A args
while read -r name rest; do
  case "$name" in ''|'#'*) continue ;; esac
  if [ -n "${args[$name]+set}" ]; then
    echo "$list: $name is listed twice"
    exit 1
  fi
  names+=("$name")
  args[$name]="$rest"
done <"$list"
if [ "${#names[@]}" -eq 0 ]; then
  echo "$list: no tests"
  exit 1
fi

cov_dir="${COV_DIR:-$logs}"
mkdir -p "$logs" "$cov_dir"
rm -f "$logs"/*.log "$logs"/*.status "$logs/summary" "$cov_dir"/*.dat

run_one() {
  local name="$1"
  local start status
  start=$SECONDS
  # shellcheck disable=SC2086
  timeout -k 30 "$limit" "$sim" +verilator+rand+reset+2 +TEST="$name" ${args[$name]} \
    "+verilator+coverage+file+$cov_dir/$name.dat" >"$logs/$name.log" 2>&1
  status=$?
  echo "wall time $((SECONDS - start)) s" >>"$logs/$name.log"
  echo "$status" >"$logs/$name.status"
}

# RUN, LONGEST WATCHDOG FIRST
# The cycle watchdog is the best guess of a test's length that the list holds,
# so the long tests start early and the suite does not end on one of them.
mapfile -t order <<<"$(for i in "${!names[@]}"; do
  cycles="$(grep -oE '\+WATCHDOG=[0-9]+' <<<"${args[${names[$i]}]}" | cut -d= -f2)"
  printf '%s %05d %s\n' "${cycles:-0}" "$i" "${names[$i]}"
done | sort -k1,1nr -k2,2n | cut -d' ' -f3)"

running=0
for name in "${order[@]}"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_one "$name" &
  running=$((running + 1))
done
wait

# RESULTS IN LIST ORDER
passed=0
failed=0
known=0
for name in "${names[@]}"; do
  log="$logs/$name.log"
  status="$(cat "$logs/$name.status" 2>/dev/null || echo none)"
  reason=""
  if [ -f "$known_file" ]; then
    reason="$(grep -E "^${suite}:${name}[[:space:]]" "$known_file" | cut -d' ' -f2- || true)"
  fi
  note=""
  case "$status" in
    124|137) note=" (time-out after $limit s)" ;;
    none) note=" (no exit status recorded)" ;;
  esac
  if [ "$status" = 0 ] \
      && grep -q '^TEST PASSED' "$log" \
      && ! grep -qE '^(TEST FAILED|%Error)|Assertion failed' "$log"; then
    passed=$((passed + 1))
    echo "PASS $name${reason:+ (listed as a known failure, now passing)}"
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    echo "KNOWN FAILURE $name$note: $reason"
  else
    failed=$((failed + 1))
    echo "FAIL $name$note (see $log)"
    tail -n 5 "$log" | sed 's/^/    /'
  fi
done
[ "$known" -eq 0 ] || echo "$known known failures, listed in dv/tests/known_failures.txt"
echo "$passed $failed $known" >"$logs/summary"
echo "$suite: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
