#!/usr/bin/env bash
# the formal wrappers and their concurrent assertions on the simulator's
# Verilator front end: build into build/formal_sim and run one random test
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/formal_sim}
cycles=${1:-200000}
seed=${2:-1}
mkdir -p "$build"
cd "$root"

# shellcheck source=../dv/common/verilator_flags.sh
source "$root/dv/common/verilator_flags.sh"
POPPY=${POPPY:-poppy}
formal=$root/dv/formal

echo "poppy verilate: building the formal wrappers"
# shellcheck disable=SC2086
if ! "$POPPY" verilate $VERILATOR_FLAGS -j "${JOBS:-2}" -Wno-lint -Wno-style --top-module vgd_formal_tb \
    -F "$formal/sim.f" --Mdir "$build/obj" -o vgd_formal_tb "$formal/vgd_formal_tb.cpp" \
    > "$build/build.log" 2>&1; then
  tail -n 40 "$build/build.log"
  echo "FAIL build"
  echo "0 passed, 1 failed"
  exit 1
fi

log=$build/run.$seed.log
"$build/obj/vgd_formal_tb" --cycles "$cycles" +verilator+seed+"$seed" > "$log" 2>&1
rc=$?

# one line per property: its assertions stayed quiet to the end of a run that
# reached its cases
properties=(
  "fifo_order fifo_watched"
  "arb_grant arb_grants"
  "arb_wait arb_long_waits"
  "epoch_count epoch_full"
  "epoch_advance epoch_advances"
  "rob_order rob_beats"
  "rob_fill rob_beats"
  "rob_progress rob_full"
  "rid_ownership rid_turns"
  "tag_ownership tag_turns"
  "cut_order cut_orders"
  "slot_order slot_heads"
  "prq_bound prq_timeouts"
  "count_fence count_fences"
  "rcv_window rcv_finds"
  "stage_take stage_takes"
  "stage_free stage_frees"
  "stage_count stage_takes"
  "stage_flags stage_late_releases"
  "sgl_ownership sgl_restarts"
  "sgl_order sgl_data_orders"
  "sgl_length sgl_last_elems"
)
finished=0
grep -qE '^ran [0-9]+ cycles' "$log" && [ "$rc" -eq 0 ] && finished=1
passed=0
failed=0
for entry in "${properties[@]}"; do
  property=${entry%% *}
  event=${entry##* }
  seen=$(grep -oE "$event [0-9]+" "$log" | awk '{print $2}' | tail -n 1)
  fired=$(grep -oE "Assertion failed in [^:]*\.${property}_[a-z_]+" "$log" | head -n 1 | sed 's/.*\.//')
  if [ -n "$fired" ]; then
    echo "FAIL $property (assertion $fired failed, see $log)"
    failed=$((failed + 1))
  elif [ "$finished" -ne 1 ]; then
    echo "FAIL $property (run stopped early or exited $rc, see $log)"
    failed=$((failed + 1))
  elif [ -z "$seen" ] || [ "$seen" -eq 0 ]; then
    echo "FAIL $property (no $event in the run)"
    failed=$((failed + 1))
  else
    echo "PASS $property ($cycles cycles, $event $seen)"
    passed=$((passed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
