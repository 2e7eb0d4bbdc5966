#!/usr/bin/env bash
# runs every unit testbench, the reference-model self-test and the top-level tests of both builds
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${JOBS:-$(nproc)}
[ "$jobs" -ge 1 ] 2>/dev/null || jobs=1

coverage=1
case "${1:-}" in
  "") ;;
  --no-coverage) coverage=0 ;;
  *) echo "usage: run_tests.sh [--no-coverage]" >&2; exit 2 ;;
esac

# coverage builds keep their assertions, so one run gives the verdict and the coverage data
if [ "$coverage" -eq 1 ]; then
  for tool in verilator verilator_coverage; do
    command -v "$tool" >/dev/null 2>&1 || { echo "FAIL tests: missing tool $tool"; exit 1; }
  done
  out=${COVERAGE_DIR:-$root/build/coverage}
  build=$out/build
  stamp=$("$root/dv/coverage/tree_stamp.sh")
  rm -rf "$out"
  mkdir -p "$out/data" "$build"
  export VERILATOR=$root/dv/coverage/verilate.sh VGD_COVERAGE_DIR=$out/data VGD_COVERAGE_BUILD=$build
else
  build=${BUILD_ROOT:-$root/build}
  rm -rf "$build/logs"
fi
mkdir -p "$build/logs"

# suites, the top-level one first because it takes longest
names=()
scripts=()
if [ -x "$root/dv/run_top.sh" ]; then
  names+=(top)
  scripts+=("$root/dv/run_top.sh")
fi
for script in "$root"/dv/unit/*/run.sh; do
  [ -e "$script" ] || continue
  names+=("$(basename "$(dirname "$script")")")
  scripts+=("$script")
done
if [ -x "$root/dv/tb/ref/run_selftest.sh" ]; then
  names+=(ref_selftest)
  scripts+=("$root/dv/tb/ref/run_selftest.sh")
fi

# The top-level suite compiles and runs its tests on the whole job limit. Unit
# suites run beside it with two compile jobs each, half the job limit of them at
# once, which oversubscribes the machine only while the top level compiles.
unit_jobs=2
[ "$jobs" -ge 2 ] || unit_jobs=1
unit_slots=$(( jobs / unit_jobs ))
[ "$unit_slots" -ge 1 ] || unit_slots=1

start_suite() {
  local name=$1 script=$2 suite_jobs=$unit_jobs
  [ "$name" = top ] && suite_jobs=$jobs
  (
    begin=$SECONDS
    if JOBS=$suite_jobs VGD_COVERAGE_MAKE_JOBS=$suite_jobs BUILD_DIR=$build/unit/$name "$script" \
        > "$build/logs/$name.log" 2>&1; then
      status=0
    else
      status=$?
    fi
    echo "$status $((SECONDS - begin))" > "$build/logs/$name.status"
  ) &
}

passed=0
failed=0
known=0
failed_suites=()

report_suite() {
  local name=$1 log=$build/logs/$1.log status seconds
  read -r status seconds < "$build/logs/$name.status" || { status=1; seconds=0; }
  echo "== $name (${seconds} s)"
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

# the top-level suite starts at once, unit suites as slots free up
declare -A running=()
units_running=0
reap_one() {
  local finished=
  wait -n -p finished || true
  [ -n "$finished" ] && [ -n "${running[$finished]:-}" ] || return 0
  [ "${running[$finished]}" = top ] || units_running=$((units_running - 1))
  report_suite "${running[$finished]}"
  unset "running[$finished]"
}

run_all() {
  local index name
  for index in "${!names[@]}"; do
    name=${names[$index]}
    if [ "$name" != top ]; then
      while [ "$units_running" -ge "$unit_slots" ]; do
        reap_one
      done
      units_running=$((units_running + 1))
    fi
    start_suite "$name" "${scripts[$index]}"
    running[$!]=$name
  done
  while [ "${#running[@]}" -gt 0 ]; do
    reap_one
  done

  echo
  if [ ${#failed_suites[@]} -ne 0 ]; then
    echo "failing suites: ${failed_suites[*]}"
  fi
  echo "$known known failures"
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ] && [ ${#failed_suites[@]} -eq 0 ]
}

if [ "$coverage" -eq 0 ]; then
  run_all
  exit
fi

# make coverage reports from this run as long as the sources are unchanged
run_all 2>&1 | tee "$out/tests.log"
status=${PIPESTATUS[0]}
echo "$status" > "$out/tests.rc"
echo "$stamp" > "$out/tree"
exit "$status"
