#!/usr/bin/env bash
# build the top-level testbench of each build and run its test list
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
base=${BUILD_DIR:-$root/build/top}
jobs=${JOBS:-$(nproc)}
builds=${BUILDS:-ro rw}
cd "$root"

# shellcheck source=common/verilator_flags.sh
source "$root/dv/common/verilator_flags.sh"
# the compile shares the job limit of the runs
VERILATOR_FLAGS=${VERILATOR_FLAGS/-j 4/-j $jobs}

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

includes=""
for dir in env drive mem agent ref common; do
  includes="$includes -I$root/dv/tb/$dir"
done

passed=0
failed=0
known=0

# build name file_list folder; sets binary, or prints the failure and returns 1
build() {
  local name=$1 file_list=$2 folder=$3
  mkdir -p "$folder/logs"
  if [ ! -e "$file_list" ]; then
    echo "FAIL build-$name file list ${file_list#"$root"/} is missing"
    return 1
  fi
  local rtl=(-F "$file_list")
  local checkers=$root/rtl/checkers.f
  [ "$name" = rw ] && checkers=$root/rtl/checkers_rw.f
  [ -e "$checkers" ] && rtl+=(-F "$checkers")
  # the checker list names its files from the repository root
  [ -e "$root/dv/checkers/checkers.f" ] && rtl+=(-f "$root/dv/checkers/checkers.f")
  local define="-DVGD_WRITE_PATH=0"
  [ "$name" = rw ] && define="-DVGD_WRITE_PATH=1"
  echo "building the $name top-level testbench"
  # shellcheck disable=SC2086
  if ! $VERILATOR $VERILATOR_FLAGS --top-module vgd_top "${rtl[@]}" \
      -CFLAGS "-std=c++17 $define $includes" ${TOP_TRACE:+--trace-fst} \
      --Mdir "$folder/obj" -o vgd_top_tb "${sources[@]}" > "$folder/logs/build.log" 2>&1; then
    tail -n 40 "$folder/logs/build.log"
    echo "FAIL build-$name see ${folder}/logs/build.log"
    return 1
  fi
  binary=$folder/obj/vgd_top_tb
}

run_one() {
  local name=$1 seed=$2
  local log=$logs/$name.$seed.log
  local start=$SECONDS
  timeout "${TEST_TIMEOUT:-900}" "$binary" --test "$name" --seed "$seed" > "$log" 2>&1
  echo $? > "$log.rc"
  echo $((SECONDS - start)) > "$log.seconds"
}
export -f run_one

# run name list folder prefix; result lines carry the prefix before the test name
run_list() {
  local name=$1 list=$2 folder=$3 prefix=$4
  if [ ! -e "$list" ]; then
    echo "FAIL ${prefix}list ${list#"$root"/} is missing"
    failed=$((failed + 1))
    return
  fi
  binary=""
  if ! build "$name" "$file_list_of" "$folder"; then
    failed=$((failed + 1))
    return
  fi
  logs=$folder/logs
  export binary logs

  # name seed [known]
  local entries=()
  while read -r test seed flag _; do
    case "$test" in '' | '#'*) continue ;; esac
    entries+=("$test $seed ${flag:-}")
  done < "$list"

  printf '%s\n' "${entries[@]}" | awk '{print $1, $2}' | xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1"'

  local entry test seed flag log rc result figure reason
  for entry in "${entries[@]}"; do
    read -r test seed flag <<< "$entry"
    log=$logs/$test.$seed.log
    rc=$(cat "$log.rc" 2>/dev/null || echo 1)
    result=$(grep -E '^(PASS|FAIL) ' "$log" | tail -n 1)
    # measured figures ride on the result line so that the test runner shows them
    figure=$(grep -E '^FIGURE ' "$log" | tail -n 1 | sed 's/^FIGURE [^:]*: //')
    if [ "$rc" -eq 0 ] && [ "${result%% *}" = PASS ]; then
      echo "PASS $prefix$test $seed${figure:+: $figure}${flag:+ (listed as a known failure)}"
      passed=$((passed + 1))
      continue
    fi
    reason=${result#FAIL "$test" "$seed" }
    [ -n "$result" ] || reason="exit $rc with no result line"
    [ "$rc" -eq 124 ] && reason="wall-clock time-out"
    case "$test" in
      throughput_* | write_throughput) [ -n "$figure" ] || reason="$reason; figure not measured" ;;
    esac
    if [ "$flag" = known ]; then
      echo "KNOWN-FAIL $prefix$test $seed $reason"
      known=$((known + 1))
    else
      echo "FAIL $prefix$test $seed $reason"
      failed=$((failed + 1))
    fi
  done
}

for b in $builds; do
  case "$b" in
    ro)
      file_list_of=${RTL_F:-$root/rtl/vgd_ro.f}
      run_list ro "${TEST_LIST:-$root/dv/tests/top/tests.list}" "$base/ro" ""
      ;;
    rw)
      file_list_of=${RTL_F_RW:-$root/rtl/vgd_rw.f}
      run_list rw "${TEST_LIST_RW:-$root/dv/tests/top/tests_rw.list}" "$base/rw" "rw/"
      ;;
    *)
      echo "FAIL build-$b no such build"
      failed=$((failed + 1))
      ;;
  esac
done

echo "$known known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
