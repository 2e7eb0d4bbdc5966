#!/usr/bin/env bash
# route checks of a finished detailed route, for a unit routed before the hook was in place
set -euo pipefail

build=$1
unit=$2
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
folder=$root/build/pnr/$build/$unit/flow
results=$folder/results/asap7/${build}_${unit}/base
lib_dir=$flow_home/platforms/asap7/lib/NLDM
macros="fakeram_256x128 fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64"

script=$folder/route_checks_run.tcl
{
  echo "define_corners WC BC"
  for corner in WC:SS BC:FF; do
    name=${corner%%:*}
    for library in AO_RVT_${corner#*:}_nldm_211120.lib.gz INVBUF_RVT_${corner#*:}_nldm_220122.lib.gz \
        OA_RVT_${corner#*:}_nldm_211120.lib.gz SIMPLE_RVT_${corner#*:}_nldm_211120.lib.gz \
        SEQ_RVT_${corner#*:}_nldm_220123.lib; do
      echo "read_liberty -corner $name $lib_dir/asap7sc7p5t_$library"
    done
    for macro in $macros; do
      echo "read_liberty -corner $name $lib_dir/$macro.lib"
    done
  done
  echo "read_db $results/5_route.odb"
  echo "read_sdc $results/5_route.sdc"
  echo "source $flow_home/platforms/asap7/setRC.tcl"
  echo "set_propagated_clock [all_clocks]"
  echo "proc route_checks {} { source $root/pnr/route_checks.tcl }"
  echo "route_checks"
} > "$script"

REPORTS_DIR=$folder/reports/asap7/${build}_${unit}/base CORNERS="WC BC" \
  laypnr -exit -threads "${NUM_CORES:-3}" "$script" > "$folder/route_checks.log" 2>&1 \
  || { tail -n 20 "$folder/route_checks.log"; exit 1; }
echo "$build/$unit: wrote 5_checks.rpt"
