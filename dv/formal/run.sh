#!/usr/bin/env bash
# Usage: dv/formal/run.sh BUILD_DIR
# Runs every task of every .sby file under dv/formal/*/ and prints one line a
# proof. Any result other than a pass (a failure, an undecided proof, an error
# or a time-out) fails the run.
set -u

build=$(realpath -m "${1:?build folder}")
root=$(cd "$(dirname "$0")" && pwd)
limit=${FORMAL_TIMEOUT:-300}
mkdir -p "$build"
command -v sby > /dev/null || { echo "FAIL: sby not found"; exit 1; }

failed=0
count=0
shopt -s nullglob
for sby in "$root"/*/*.sby; do
  dir=$(dirname "$sby")
  base=$(basename "$dir")_$(basename "$sby" .sby)
  tasks=$(awk '/^\[/ { in_tasks = ($0 == "[tasks]"); next } in_tasks && NF { print $1 }' "$sby")
  [ -n "$tasks" ] || tasks="-"
  for task in $tasks; do
    name=$base
    args=()
    if [ "$task" != "-" ]; then
      name=${base}_$task
      args=("$task")
    fi
    work=$build/$name
    start=$(date +%s)
    (cd "$dir" && timeout "$limit" sby -f -d "$work" "$(basename "$sby")" "${args[@]}") \
      > "$build/$name.log" 2>&1
    rc=$?
    secs=$(( $(date +%s) - start ))
    count=$((count + 1))

    config=$work/config.sby
    mode=$(awk '$1 == "mode" { print $2 }' "$config" 2> /dev/null)
    depth=$(awk '$1 == "depth" { print $2 }' "$config" 2> /dev/null)
    engine=$(awk '/^\[/ { in_eng = ($0 == "[engines]"); next } in_eng && NF { $1 = $1; print; exit }' \
             "$config" 2> /dev/null)
    status=$(awk '{ print $1; exit }' "$work/status" 2> /dev/null)

    if [ "$rc" -eq 124 ]; then
      result="FAIL (time-out after ${limit} s)"
    elif [ "$rc" -ne 0 ] || [ "$status" != "PASS" ]; then
      result="FAIL (${status:-ERROR}, see $build/$name.log)"
    else
      case "$mode" in
        prove)
          if [ "${engine%% *}" = "smtbmc" ]; then
            result="proved (k-induction, k = ${depth:-20})"
          else
            result="proved"
          fi
          ;;
        bmc) result="bounded, depth ${depth:-20}" ;;
        cover) result="all covers reached within depth ${depth:-20}" ;;
        *) result="FAIL (unknown mode '$mode')" ;;
      esac
    fi
    case "$result" in
      FAIL*) failed=$((failed + 1)) ;;
    esac
    printf '%-24s %-20s %-45s %4d s\n' "$name" "${engine:-?}" "$result" "$secs"
  done
done

if [ "$count" -eq 0 ]; then
  echo "FAIL: no proofs found under $root"
  exit 1
fi
if [ "$failed" -ne 0 ]; then
  echo "FORMAL FAILED: $failed of $count proofs"
  exit 1
fi
echo "FORMAL PASSED: $count proofs"
