#!/usr/bin/env bash
# runs every unit testbench, the reference-model self-test and the top-level tests of both builds
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_ROOT:-$root/build}
passed=0
failed=0
known=0
failed_suites=()

run_suite() {
  local name=$1 script=$2 log
  log=$build/logs/$name.log
  mkdir -p "$build/logs"
  echo "== $name"
  if BUILD_DIR=$build/unit/$name "$script" > "$log" 2>&1; then
    status=0
  else
    status=$?
  fi
  grep -E '^(PASS|FAIL|KNOWN-FAIL)' "$log" || true
  local summary
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "FAIL $name: no summary line (exit $status)"
    tail -n 20 "$log"
    failed=$((failed + 1))
    failed_suites+=("$name")
    return
  fi
  local p f k
  k=$(grep -E '^[0-9]+ known failures' "$log" | tail -n 1 | awk '{print $1}')
  known=$((known + ${k:-0}))
  p=$(echo "$summary" | awk '{print $1}')
  f=$(echo "$summary" | awk '{print $3}')
  passed=$((passed + p))
  failed=$((failed + f))
  if [ "$status" -ne 0 ] || [ "$f" -ne 0 ]; then
    failed_suites+=("$name")
    [ "$f" -ne 0 ] || failed=$((failed + 1))
    tail -n 20 "$log"
  fi
}

for script in "$root"/dv/unit/*/run.sh; do
  [ -e "$script" ] || continue
  run_suite "$(basename "$(dirname "$script")")" "$script"
done

if [ -x "$root/dv/tb/ref/run_selftest.sh" ]; then
  run_suite ref_selftest "$root/dv/tb/ref/run_selftest.sh"
fi

if [ -x "$root/dv/run_top.sh" ]; then
  run_suite top "$root/dv/run_top.sh"
fi

echo
if [ ${#failed_suites[@]} -ne 0 ]; then
  echo "failing suites: ${failed_suites[*]}"
fi
echo "$known known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
