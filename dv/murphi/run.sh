#!/usr/bin/env bash
# Usage: run.sh MODEL NAME BUILD_DIR EXPECT [SED_EXPR...]
# EXPECT is "pass" or a string the counterexample must contain.
set -u
model="$1"
name="$2"
build="$3"
expect="$4"
shift 4
threads="${THREADS:-2}"
limit="${TIME_LIMIT:-300}"

mkdir -p "$build"
src="$build/$name.m"
cp "$model" "$src"
for expr in "$@"; do
  before=$(md5sum <"$src")
  sed -i "$expr" "$src"
  if [ "$before" = "$(md5sum <"$src")" ]; then
    echo "FAIL $name: edit '$expr' changed nothing"
    exit 1
  fi
done

if ! rumur --threads "$threads" --deadlock-detection off "$src" -o "$build/$name.c" >"$build/$name.rumur.log" 2>&1; then
  echo "FAIL $name: rumur could not build the model (see $build/$name.rumur.log)"
  exit 1
fi
if ! gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >"$build/$name.cc.log" 2>&1; then
  echo "FAIL $name: the verifier did not compile (see $build/$name.cc.log)"
  exit 1
fi

start=$(date +%s)
timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1
rc=$?
seconds=$(( $(date +%s) - start ))
states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -n 1)
if [ "$rc" -eq 124 ]; then
  echo "FAIL $name: no result within $limit s"
  exit 1
fi

if [ "$expect" = "pass" ]; then
  if [ "$rc" -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
    echo "PASS $name: $states in $seconds s"
    exit 0
  fi
  found=$(grep -m 1 -E 'violated|failed|error:|error trace|not hit' "$build/$name.log" | sed 's/^[[:space:]]*//')
  missed=$(grep -E 'cover ".*" not hit' "$build/$name.log" | sed 's/^[[:space:]]*//' | tr '\n' ' ')
  if [ -n "$missed" ]; then
    found="$missed"
  fi
  echo "FAIL $name: $found ($states in $seconds s, trace in $build/$name.log)"
  exit 1
fi

if [ "$rc" -ne 0 ] && grep -qF "$expect" "$build/$name.log"; then
  echo "PASS $name: counterexample found as expected, '$expect' ($states in $seconds s)"
  exit 0
fi
echo "FAIL $name: expected a counterexample with '$expect' (exit $rc, $states in $seconds s)"
exit 1
