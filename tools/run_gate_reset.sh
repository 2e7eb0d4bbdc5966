#!/usr/bin/env bash
# reset of a synthesized netlist from unknown values, in the simulator's four-state
# mode with the cell models' timing off
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
gate_build=${GATE_BUILD:-ro}

fail() {
  echo "FAIL gate-reset $*"
  exit 1
}

case "$gate_build" in
  ro) synth_target=synth-ro ;;
  rw) synth_target=synth-rw ;;
  *) fail "GATE_BUILD is $gate_build, not ro or rw" ;;
esac
build=$root/build/gate_reset/$gate_build
netlist=${GATE_NETLIST:-$root/build/synth/vgd_$gate_build/vgd_top.v}
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
threads=${JOBS:-2}
POPPY=${POPPY:-poppy}
mkdir -p "$build"

[ -e "$netlist" ] || fail "netlist ${netlist#"$root"/} is missing (make $synth_target)"
models=("$cells"/asap7sc7p5t_*_RVT_TT_*.v)
[ "${#models[@]}" -eq 5 ] && [ -e "${models[0]}" ] || fail "cell models not found in $cells"

# registers, latches and the cells' tables start at x unless an option says otherwise
log=$build/run.log
echo "poppy sim: reset of the $gate_build netlist ${netlist#"$root"/} from x"
(cd "$build" && "$POPPY" sim -nospecify --timescale 1ns/1ps --threads "$threads" --build-threads "$threads" \
  "$root/rtl/pkg/vgd_pkg.sv" "$netlist" "${models[@]}" -F "$root/dv/macros/macros.f" \
  "$root/dv/gate/vgd_gate_reset_tb.sv" --top vgd_gate_reset_tb) > "$log" 2>&1
rc=$?

grep -E '^(ERROR|FATAL|before R0|[0-9]+ cycles checked)' "$log"
if [ "$rc" -eq 0 ] && grep -q '^PASS gate reset' "$log"; then
  echo "PASS gate-reset $gate_build"
  exit 0
fi
grep -q '^[0-9]* cycles checked' "$log" || tail -n 20 "$log"
fail "exit $rc, see ${log#"$root"/}"
