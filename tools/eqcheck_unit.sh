#!/usr/bin/env bash
# eqcheck of one unit's routed netlist against its RTL reference
set -euo pipefail

build=$1
unit=$2
budget=${EQ_BUDGET_S:-1800}

root=$(cd "$(dirname "$0")/.." && pwd)
folder=$root/build/pnr/$build/$unit
work=$folder/eqcheck
routed=$folder/flow/results/asap7/${build}_${unit}/base/6_final.v
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM

top=$(cat "$folder/synth/top.txt")
for input in "$folder/synth/ref.v" "$folder/synth/ref.v.boxes" "$folder/synth/ref.findings" "$routed"; do
  [ -f "$input" ] || { echo "$build/$unit: missing $input"; exit 5; }
done

if grep -Eq '^(z|latch) ' "$folder/synth/ref.findings"; then
  echo "$build/$unit: the reference has z or latch findings; see $folder/synth/ref.findings"
  exit 4
fi

# The netlist must agree with the reference whatever an x of the reference holds (golden_x: free).
golden_x=free

# eqcheck refuses links and inputs in its working folder
rm -rf "$work"
mkdir -p "$work/in"
cp "$folder/synth/ref.v" "$folder/synth/ref.v.boxes" "$routed" "$work/in/"
cp -r "$folder/synth/stages" "$work/in/stages"

libs=$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_2* \
  "$lib_dir"/{fakeram_256x128,fakeram7_256x256,fakeregfile_64x64,fakeregfile_128x64}.lib | sed "s/.*/'&'/" | paste -sd,)
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/6_final.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $budget
threads: ${NUM_CORES:-3}
report_json: report.json
JOB

eqcheck --version > "$work/version.txt"
start=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml > eqcheck.log 2>&1) || status=$?
finished=$(date +%s)
verdict=$(grep -o 'Verdict: [A-Z ]*' "$work/eqcheck.log" | tail -1 || true)
printf '%s/%s: exit %d, %s, golden_x %s, %d s\n' "$build" "$unit" $status "${verdict:-no verdict}" "$golden_x" \
  $((finished - start)) \
  | tee "$work/result.txt"
if [ $status -ne 0 ] && [ $golden_x = free ] && grep -Eq '^(x|undriven|full_case|parallel_case) ' "$folder/synth/ref.findings"; then
  echo "$build/$unit: the reference findings name an x; one that reaches a register or an output fails under golden_x free"
fi
exit $status
