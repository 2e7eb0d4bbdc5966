#!/usr/bin/env bash
# build the top-level testbench of each build and run its test list
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
base=${BUILD_DIR:-$root/build/top}
jobs=${JOBS:-$(nproc)}
builds=${BUILDS:-ro rw}
mkdir -p "$base"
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

# build name file_list folder; prints the failure and returns 1 if it does not build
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
}

run_one() {
  local binary=$1 logs=$2 name=$3 seed=$4
  local log=$logs/$name.$seed.log
  local start=$SECONDS
  timeout "${TEST_TIMEOUT:-900}" "$binary" --test "$name" --seed "$seed" > "$log" 2>&1
  echo $? > "$log.rc"
  echo $((SECONDS - start)) > "$log.seconds"
}
export -f run_one

# build name: file list, test list and result prefix of one build
setup() {
  case "$1" in
    ro)
      file_list_of=${RTL_F:-$root/rtl/vgd_ro.f}
      list_of=${TEST_LIST:-$root/dv/tests/top/tests.list}
      prefix_of=""
      ;;
    rw)
      file_list_of=${RTL_F_RW:-$root/rtl/vgd_rw.f}
      list_of=${TEST_LIST_RW:-$root/dv/tests/top/tests_rw.list}
      prefix_of="rw/"
      ;;
    *) return 1 ;;
  esac
}

# report list logs prefix; result lines carry the prefix before the test name
report() {
  local list=$1 logs=$2 prefix=$3
  local test seed flag log rc result figure reason
  while read -r test seed flag _; do
    case "$test" in '' | '#'*) continue ;; esac
    log=$logs/$test.$seed.log
    rc=$(cat "$log.rc" 2>/dev/null || echo 1)
    result=$(grep -E '^(PASS|FAIL) ' "$log" 2>/dev/null | tail -n 1)
    # measured figures ride on the result line so that the test runner shows them
    figure=$(grep -E '^FIGURE ' "$log" 2>/dev/null | tail -n 1 | sed 's/^FIGURE [^:]*: //')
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
  done < "$list"
}

# every build compiles at once, then one pool runs the tests of all builds
declare -A build_pid=()
for b in $builds; do
  if ! setup "$b"; then
    echo "FAIL build-$b no such build"
    failed=$((failed + 1))
    continue
  fi
  if [ ! -e "$list_of" ]; then
    echo "FAIL ${prefix_of}list ${list_of#"$root"/} is missing"
    failed=$((failed + 1))
    continue
  fi
  rm -rf "$base/$b/logs"
  build "$b" "$file_list_of" "$base/$b" > "$base/$b.build.out" 2>&1 &
  build_pid[$b]=$!
done

entries=$base/entries
: > "$entries"
ready=()
for b in $builds; do
  [ -n "${build_pid[$b]:-}" ] || continue
  if ! wait "${build_pid[$b]}"; then
    cat "$base/$b.build.out"
    failed=$((failed + 1))
    continue
  fi
  cat "$base/$b.build.out"
  ready+=("$b")
  setup "$b"
  while read -r test seed _; do
    case "$test" in '' | '#'*) continue ;; esac
    echo "$base/$b/obj/vgd_top_tb $base/$b/logs $test $seed" >> "$entries"
  done < "$list_of"
done

# builds only, for runners that bring their own tests
if [ -n "${BUILD_ONLY:-}" ]; then
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
fi

xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3"' < "$entries"

for b in "${ready[@]}"; do
  setup "$b"
  report "$list_of" "$base/$b/logs" "$prefix_of"
done

echo "$known known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
