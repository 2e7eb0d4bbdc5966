#!/usr/bin/env bash
# top-level testbench through the simulator's Verilator front end: build into
# build/top_sim and run one test (example_descriptor, seed 1, unless given)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/top_sim
test=${1:-example_descriptor}
seed=${2:-1}
mkdir -p "$build"
cd "$root"

# shellcheck source=../dv/common/verilator_flags.sh
source "$root/dv/common/verilator_flags.sh"
POPPY=${POPPY:-poppy}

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

rtl=(-F "$root/rtl/vgd_ro.f")
[ -e "$root/rtl/checkers.f" ] && rtl+=(-F "$root/rtl/checkers.f")
[ -e "$root/dv/checkers/checkers.f" ] && rtl+=(-f "$root/dv/checkers/checkers.f")

includes=""
for dir in env drive mem agent ref common; do
  includes="$includes -I$root/dv/tb/$dir"
done

echo "poppy verilate: building top-level testbench"
# shellcheck disable=SC2086
if ! "$POPPY" verilate $VERILATOR_FLAGS --top-module vgd_top "${rtl[@]}" -CFLAGS "-std=c++17 $includes" \
    --Mdir "$build/obj" -o vgd_top_tb "${sources[@]}" > "$build/build.log" 2>&1; then
  tail -n 40 "$build/build.log"
  echo "FAIL build"
  echo "0 passed, 1 failed"
  exit 1
fi

log=$build/$test.$seed.log
"$build/obj/vgd_top_tb" --test "$test" --seed "$seed" > "$log" 2>&1
rc=$?
result=$(grep -E '^(PASS|FAIL) ' "$log" | tail -n 1)
[ -n "$result" ] || result="FAIL $test $seed exit $rc with no result line"
echo "$result"
if [ "$rc" -eq 0 ] && [ "${result%% *}" = PASS ]; then
  echo "1 passed, 0 failed"
  exit 0
fi
echo "0 passed, 1 failed"
exit 1
