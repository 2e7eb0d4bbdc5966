#!/usr/bin/env bash
# run the random top-level tests of both builds over many seeds
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
base=${BUILD_DIR:-$root/build/soak}
jobs=${JOBS:-$(nproc)}
seeds=${SEEDS:-50}
first_seed=${FIRST_SEED:-1000}
list=${SOAK_LIST:-$root/dv/tests/top/soak.list}
export TEST_TIMEOUT=${TEST_TIMEOUT:-900}
cd "$root"

if [ ! -e "$list" ]; then
  echo "FAIL soak list ${list#"$root"/} is missing"
  exit 1
fi

# the testbench of make test, built once per build
mkdir -p "$base"
if ! BUILD_ONLY=1 BUILD_DIR=$base JOBS=$jobs "$root/dv/run_top.sh" > "$base/build.log" 2>&1; then
  grep -E '^FAIL' "$base/build.log" || tail -n 40 "$base/build.log"
  exit 1
fi

# build test seed, test-major in list order; seeds fixed in a test list are skipped
fixed_list() { [ "$1" = rw ] && echo "$root/dv/tests/top/tests_rw.list" || echo "$root/dv/tests/top/tests.list"; }
queue=$base/queue
: > "$queue"
while read -r test builds; do
  case "$test" in '' | '#'*) continue ;; esac
  for b in $builds; do
    count=0
    seed=$first_seed
    while [ "$count" -lt "$seeds" ]; do
      if ! grep -Eq "^$test $seed( |\$)" "$(fixed_list "$b")"; then
        echo "$b $test $seed" >> "$queue"
        rm -f "$base/$b/soak/$test.$seed.log.result"
        count=$((count + 1))
      fi
      seed=$((seed + 1))
    done
  done
done < "$list"

soak_one() {
  local build=$1 test=$2 seed=$3
  local log=$base/$build/soak/$test.$seed.log result reason rc
  local prefix=""
  [ "$build" = rw ] && prefix=rw/
  mkdir -p "$base/$build/soak"
  timeout "$TEST_TIMEOUT" "$base/$build/obj/vgd_top_tb" --test "$test" --seed "$seed" > "$log" 2>&1
  rc=$?
  result=$(grep -E '^(PASS|FAIL) ' "$log" | tail -n 1)
  if [ "$rc" -eq 0 ] && [ "${result%% *}" = PASS ]; then
    echo pass > "$log.result"
    return
  fi
  reason=${result#FAIL "$test" "$seed" }
  [ -n "$result" ] || reason="exit $rc with no result line"
  [ "$rc" -eq 124 ] && reason="wall-clock time-out after $TEST_TIMEOUT s"
  echo "fail $reason" > "$log.result"
  echo "FAIL $prefix$test $seed $reason"
}
export -f soak_one
export base

xargs -P "$jobs" -L 1 bash -c 'soak_one "$0" "$1" "$2"' < "$queue"

failed_total=0
for b in ro rw; do
  passed=0
  failed=0
  while read -r build test seed; do
    [ "$build" = "$b" ] || continue
    result=$base/$b/soak/$test.$seed.log.result
    if [ "$(cut -d' ' -f1 "$result" 2>/dev/null)" = pass ]; then
      passed=$((passed + 1))
    else
      [ -e "$result" ] || echo "FAIL $b/$test $seed no result"
      failed=$((failed + 1))
    fi
  done < "$queue"
  [ $((passed + failed)) -gt 0 ] && echo "$b: $passed passed, $failed failed"
  failed_total=$((failed_total + failed))
done
[ "$failed_total" -eq 0 ]
