#!/usr/bin/env bash
# top-level testbench on a synthesized netlist, through the simulator's Verilator front end
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
gate_build=${GATE_BUILD:-ro}

fail() {
  echo "FAIL $*"
  echo "0 passed, 1 failed"
  exit 1
}

case "$gate_build" in
  ro)
    default_test=example_descriptor
    default_seed=1
    write_path=0
    checkers=$root/dv/gate/checkers.f
    synth_target=synth-ro
    ;;
  rw)
    default_test=write_example
    default_seed=501
    write_path=1
    checkers=$root/dv/gate/checkers_rw.f
    synth_target=synth-rw
    ;;
  *) fail "GATE_BUILD is $gate_build, not ro or rw" ;;
esac
build=${GATE_DIR:-$root/build/gate_sim/$gate_build}
test=${1:-$default_test}
seed=${2:-$default_seed}
netlist=${GATE_NETLIST:-$root/build/synth/vgd_$gate_build/vgd_top.v}
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
mkdir -p "$build"
cd "$root"

export JOBS=${JOBS:-2}
# shellcheck source=../dv/common/verilator_flags.sh
source "$root/dv/common/verilator_flags.sh"
POPPY=${POPPY:-poppy}

[ -e "$netlist" ] || fail "netlist ${netlist#"$root"/} is missing (make $synth_target)"
models=("$cells"/asap7sc7p5t_*_RVT_TT_*.v)
[ "${#models[@]}" -eq 5 ] && [ -e "${models[0]}" ] || fail "cell models not found in $cells"

# tests that read internal signals of the RTL (the root header) cannot build on a netlist
sources=()
left_out=()
for dir in env drive mem agent ref; do
  for file in "$root"/dv/tb/$dir/*.cpp; do
    [ -e "$file" ] || continue
    grep -q 'int main(' "$file" && [ "$dir" != env ] && continue
    sources+=("$file")
  done
done
for file in "$root"/dv/tests/top/*.cpp; do
  [ -e "$file" ] || continue
  if grep -q '___024root.h' "$file"; then
    left_out+=("${file#"$root"/}")
    continue
  fi
  sources+=("$file")
done
[ "${#left_out[@]}" -eq 0 ] || echo "left out of the gate-level build: ${left_out[*]}"

includes=""
for dir in env drive mem agent ref common; do
  includes="$includes -I$root/dv/tb/$dir"
done

# the netlist's own lint findings are not the testbench's
VERILATOR_FLAGS="$VERILATOR_FLAGS -Wno-lint -Wno-style"

echo "poppy verilate: building the $gate_build gate-level testbench from ${netlist#"$root"/}"
# shellcheck disable=SC2086
if ! "$POPPY" verilate $VERILATOR_FLAGS --top-module vgd_top "$netlist" "${models[@]}" \
    -F "$root/dv/macros/macros.f" -f "$checkers" \
    -CFLAGS "-std=c++17 -DVGD_WRITE_PATH=$write_path $includes" \
    --Mdir "$build/obj" -o vgd_top_tb "${sources[@]}" > "$build/build.log" 2>&1; then
  tail -n 40 "$build/build.log"
  fail "build, see ${build#"$root"/}/build.log"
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
tail -n 20 "$log"
echo "0 passed, 1 failed"
exit 1
