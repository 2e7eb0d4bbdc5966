#!/usr/bin/env bash
# synthesis of one unit as its own top, then the OpenROAD flow scripts with laypnr
set -euo pipefail

build=$1
unit=$2
parameters=${3:-}
stop=${4:-}

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cores=${NUM_CORES:-3}
folder=${PNR_UNIT_FOLDER:-$root/build/pnr/$build/$unit}

case $build in
  vgd_ro) file_list=$root/syn/vgd_ro_syn.f ;;
  vgd_rw) file_list=$root/syn/vgd_rw_syn.f ;;
  *) echo "unknown build $build"; exit 1 ;;
esac

top=${unit}_unit
start=$(date +%s)

# resume: keep the netlist and the finished stages, and redo the stages after them
if [ "$stop" = resume ]; then
  results=$folder/flow/results/asap7/${build}_${unit}/base
  keep=(-o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")
  synthesized=$start
else
  keep=()
  rm -rf "$folder"
  mkdir -p "$folder/synth" "$folder/flow"

  # the unit inside a wrapper with plain ports
  python3 "$root/syn/unit_wrapper.py" "$root/rtl" "$unit" "$folder/synth/$top.sv"
  printf -- '-F %s\n%s\n' "$file_list" "$folder/synth/$top.sv" > "$folder/synth/files.f"
  echo "$top" > "$folder/synth/top.txt"

  # synthesis
  gatesyn --version > "$folder/synth/version.txt"
  (cd "$folder/synth" && SYNTH_THREADS=$cores gatesyn "$root/tools/synth.tcl" unit "$top" "$folder/synth/files.f" \
    "$root/syn/vgd.sdc" "$folder/synth" "$parameters" > synth.log 2>&1) \
    || { tail -n 20 "$folder/synth/synth.log"; exit 1; }
  synthesized=$(date +%s)
  if [ "$stop" = synth ]; then
    printf 'synthesis %d s\n' $((synthesized - start)) | tee "$folder/time.txt"
    exit 0
  fi
fi

# place and route
laypnr -version > "$folder/flow/version.txt" 2>&1
status=0
make -f "$flow_home/Makefile" "${keep[@]}" \
  DESIGN_CONFIG="$root/pnr/config.mk" \
  WORK_HOME="$folder/flow" \
  PNR_ROOT="$root" PNR_BUILD="$build" PNR_UNIT="$unit" PNR_TOP="$top" \
  PNR_NETLIST="$folder/synth/$top.v" \
  OPENROAD_EXE="$(command -v laypnr)" \
  YOSYS_EXE="$(command -v yosys)" \
  NUM_CORES="$cores" >> "$folder/flow.log" 2>&1 || status=$?
finished=$(date +%s)

printf 'synthesis %d s, layout %d s, exit %d\n' $((synthesized - start)) $((finished - synthesized)) $status \
  | tee -a "$folder/time.txt"
if [ $status -ne 0 ]; then
  tail -n 30 "$folder/flow.log"
fi
exit $status
