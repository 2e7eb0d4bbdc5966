#!/usr/bin/env bash
# build the top-level testbench once and run dv/tests/top/tests.list
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/top
list=${TEST_LIST:-$root/dv/tests/top/tests.list}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/logs"
cd "$root"

# shellcheck source=common/verilator_flags.sh
source "$root/dv/common/verilator_flags.sh"

sources=()
for dir in env drive mem agent ref; do
  for file in "$root"/dv/tb/$dir/*.cpp; do
    [ -e "$file" ] || continue
    grep -q 'int main(' "$file" && [ "$dir" != env ] && continue
    sources+=("$file")
  done
done
for file in "$root"/dv/tests/top/*.cpp; do
  [ -e "$file" ] && sources+=("$file")
done

rtl=(-F "${RTL_F:-$root/rtl/vgd_ro.f}")
[ -e "$root/rtl/checkers.f" ] && rtl+=(-F "$root/rtl/checkers.f")
# the checker list names its files from the repository root
[ -e "$root/dv/checkers/checkers.f" ] && rtl+=(-f "$root/dv/checkers/checkers.f")

includes=""
for dir in env drive mem agent ref common; do
  includes="$includes -I$root/dv/tb/$dir"
done

echo "building top-level testbench"
# shellcheck disable=SC2086
if ! $VERILATOR $VERILATOR_FLAGS --top-module vgd_top "${rtl[@]}" \
    -CFLAGS "-std=c++17 $includes" ${TOP_TRACE:+--trace-fst} \
    --Mdir "$build/obj" -o vgd_top_tb "${sources[@]}" > "$build/logs/build.log" 2>&1; then
  tail -n 40 "$build/logs/build.log"
  echo "FAIL build"
  echo "0 passed, 1 failed"
  exit 1
fi
binary=$build/obj/vgd_top_tb

# name seed [known]
entries=()
while read -r name seed flag _; do
  case "$name" in ''|'#'*) continue ;; esac
  entries+=("$name $seed ${flag:-}")
done < "$list"

run_one() {
  local name=$1 seed=$2
  local log=$build/logs/$name.$seed.log
  local start=$SECONDS
  timeout "${TEST_TIMEOUT:-900}" "$binary" --test "$name" --seed "$seed" > "$log" 2>&1
  echo $? > "$log.rc"
  echo $((SECONDS - start)) > "$log.seconds"
}
export -f run_one
export binary build

printf '%s\n' "${entries[@]}" | awk '{print $1, $2}' | xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1"'

passed=0
failed=0
known=0
for entry in "${entries[@]}"; do
  read -r name seed flag <<< "$entry"
  log=$build/logs/$name.$seed.log
  rc=$(cat "$log.rc" 2>/dev/null || echo 1)
  result=$(grep -E '^(PASS|FAIL) ' "$log" | tail -n 1)
  # measured targets ride on the result line so that the test runner shows them
  figure=$(grep -E '^FIGURE ' "$log" | tail -n 1 | sed 's/^FIGURE [^:]*: //')
  if [ "$rc" -eq 0 ] && [ "${result%% *}" = PASS ]; then
    echo "PASS $name $seed${figure:+: $figure}${flag:+ (listed as a known failure)}"
    passed=$((passed + 1))
    continue
  fi
  reason=${result#FAIL "$name" "$seed" }
  [ -n "$result" ] || reason="exit $rc with no result line"
  [ "$rc" -eq 124 ] && reason="wall-clock time-out"
  case "$name" in
    throughput_*) [ -n "$figure" ] || reason="$reason; target not measured" ;;
  esac
  if [ "$flag" = known ]; then
    echo "KNOWN-FAIL $name $seed $reason"
    known=$((known + 1))
  else
    echo "FAIL $name $seed $reason"
    failed=$((failed + 1))
  fi
done

echo "$known known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
