#!/usr/bin/env bash
# Usage: dv/formal/run.sh BUILD_DIR
# An undecided proof, an error or a time-out fails the run like a failed proof.
set -u

build=$(realpath -m "${1:?build folder}")
root=$(cd "$(dirname "$0")" && pwd)
limit=${FORMAL_TIMEOUT:-1800}
jobs=${FORMAL_JOBS:-3}
mkdir -p "$build"
command -v sby > /dev/null || { echo "FAIL: sby not found"; exit 1; }

# One proof: run it and leave its result line in NAME.result
prove() {
  local dir=$1 sby=$2 task=$3 name=$4
  local work=$build/$name
  local args=()
  [ "$task" != "-" ] && args=("$task")
  local start rc secs config mode depth engine status result
  start=$(date +%s)
  (cd "$dir" && timeout "$limit" sby -f -d "$work" "$(basename "$sby")" "${args[@]}") \
    > "$build/$name.log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))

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
  printf '%-24s %-20s %-45s %4d s\n' "$name" "${engine:-?}" "$result" "$secs" \
    > "$build/$name.result"
}

names=()
shopt -s nullglob
for sby in "$root"/*/*.sby; do
  dir=$(dirname "$sby")
  base=$(basename "$dir")_$(basename "$sby" .sby)
  tasks=$(awk '/^\[/ { in_tasks = ($0 == "[tasks]"); next } in_tasks && NF { print $1 }' "$sby")
  [ -n "$tasks" ] || tasks="-"
  for task in $tasks; do
    name=$base
    [ "$task" != "-" ] && name=${base}_$task
    rm -f "$build/$name.result"
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    prove "$dir" "$sby" "$task" "$name" &
    names+=("$name")
  done
done
wait

if [ "${#names[@]}" -eq 0 ]; then
  echo "FAIL: no proofs found under $root"
  exit 1
fi
failed=0
for name in "${names[@]}"; do
  if [ -f "$build/$name.result" ]; then
    cat "$build/$name.result"
    grep -q ' FAIL ' "$build/$name.result" && failed=$((failed + 1))
  else
    printf '%-24s %s\n' "$name" "FAIL (no result)"
    failed=$((failed + 1))
  fi
done
if [ "$failed" -ne 0 ]; then
  echo "FORMAL FAILED: $failed of ${#names[@]} proofs"
  exit 1
fi
echo "FORMAL PASSED: ${#names[@]} proofs"
