#!/usr/bin/env bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${BUILD_DIR:-$root/build/formal}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build"

# property and the job file that proves it
proofs=(
  "fifo_order fifo"
  "arb_grant arbiter"
  "arb_wait arbiter"
  "epoch_count epoch"
  "epoch_advance epoch"
  "rob_order rob"
  "rob_fill rob"
  "rob_progress rob"
  "rid_ownership rid"
  "tag_ownership tags"
  "cut_order cut"
  "slot_order slots"
  "prq_bound prq"
  "count_fence count"
  "rcv_window rcv"
  "stage_take stage"
  "stage_free stage"
  "stage_count stage"
  "stage_flags stage"
  "sgl_ownership sgl"
  "sgl_order sgl"
  "sgl_length sgl"
  "pick_grant pick"
  "pick_wait pick"
)

# jobs whose deliberate test bugs are found by bmc, and its depth: PRG_TIMEOUT
# of 1 and 64 more cycles, after the page request of the earliest trace for prq;
# a miss, its fill and the discard that follows for stage, whose jobs pdr did not
# finish in the time tried; the second DATA element of a walk for sgl
bounded=(
  "prq 72"
  "stage 12"
  "sgl 31"
)

# the engine's limit is the job file's; the outer one only catches a hung job
job_limit() { awk '$1 == "timeout" { print $2; exit }' "$1"; }

run_proof() {
  local property=$1 job=$2
  local dir=$build/$property
  local log=$build/$property.log
  local start=$SECONDS
  rm -rf "$dir"
  (cd "$here" && timeout "$(($(job_limit "$here/$job.sby") + 60))" sby -f -d "$dir" "$job.sby" "$property") >"$log" 2>&1
  local rc=$?
  local seconds=$((SECONDS - start))
  local status
  status=$(grep -oE 'DONE \([A-Z]+, rc=[0-9]+\)' "$log" | tail -n 1 | sed -E 's/DONE \(([A-Z]+),.*/\1/')
  [ -n "$status" ] || status=NONE
  [ "$rc" -eq 124 ] && status=TIMEOUT

  # a job that lost its assertions, or was read without its property, must not pass
  local asserts=0
  if [ -e "$dir/model/design.il" ]; then
    asserts=$(grep -c 'parameter \\FLAVOR "assert"' "$dir/model/design.il")
  fi
  local define=PROP_${property^^}
  if ! grep -q -- "-D $define " "$dir/config.sby" 2>/dev/null \
      || ! grep -q "^\`ifdef $define\$" "$here"/vgd_formal_*.sv; then
    asserts=0
  fi

  local method
  if grep -q 'successful proof by k-induction' "$log"; then
    method="k-induction, depth $(sed -nE 's/^depth +([0-9]+).*/\1/p' "$dir/config.sby" | tail -n 1)"
  elif grep -q 'engine_0 (abc pdr) returned PASS' "$log"; then
    method="pdr"
  elif grep -q '^mode bmc' "$dir/config.sby" && grep -qE 'engine_0 \((abc bmc3|smtbmc[^)]*)\) returned (PASS|pass)$' "$log"; then
    method="bounded, bmc to depth $(sed -nE 's/^depth +([0-9]+).*/\1/p' "$dir/config.sby" | tail -n 1)"
  else
    method="no proof"
  fi

  if [ "$status" = PASS ] && [ "$asserts" -gt 0 ] && [ "$method" != "no proof" ]; then
    echo "PASS $property ($method, $asserts assertions, ${seconds}s)"
  elif [ "$status" = PASS ]; then
    echo "FAIL $property (passed with $asserts assertions and $method, see $log)"
  else
    echo "FAIL $property ($status after ${seconds}s, see $log)"
  fi
}

# deliberate test bugs, each in a copy of the RTL, must make their property fail
if [ "${1:-}" = --mutants ]; then
  passed=0
  failed=0
  number=0
  while IFS=$'\t' read -r property file text replacement; do
    case "$property" in '#'* | '') continue ;; esac
    number=$((number + 1))
    copy=$build/mutants/$number
    rm -rf "$copy" && mkdir -p "$copy/dv"
    cp -r "$root/rtl" "$copy/rtl"
    cp -r "$root/dv/macros" "$root/dv/formal" "$copy/dv/"
    if ! python3 -c 'import sys
path, text, replacement = sys.argv[1:4]
source = open(path).read()
if source.count(text) != 1:
    sys.exit(1)
open(path, "w").write(source.replace(text, replacement))' "$copy/$file" "$text" "$replacement"; then
      echo "FAIL mutant $number $property (text not found once in $file)"
      failed=$((failed + 1))
      continue
    fi
    job=
    for entry in "${proofs[@]}"; do
      [ "${entry%% *}" = "$property" ] && job=${entry##* }
    done
    # a failed induction step is no trace from reset, so the copies of jobs
    # proven by k-induction run pdr instead, without the invariants that only
    # serve the induction; a bound fails only after its many cycles, deeper
    # than pdr reaches in the limit, so those copies run bmc to a set depth
    depth=
    for entry in "${bounded[@]}"; do
      [ "${entry%% *}" = "$job" ] && depth=${entry##* }
    done
    python3 -c 'import re, sys
path, depth = sys.argv[1], sys.argv[2]
lines = open(path).read().split("\n")
stepped = {m.group(1) for m in (re.match(r"(\w+: )?depth \d+$", line) for line in lines) if m}
kept = []
for line in lines:
    match = re.match(r"(\w+: )?(depth \d+|smtbmc .*|mode prove)$", line)
    if match and match.group(1) in stepped:
        if depth and match.group(2) == "mode prove":
            kept.append((match.group(1) or "") + "mode bmc")
        elif depth and match.group(2).startswith("depth"):
            kept.append((match.group(1) or "") + "depth " + depth)
        elif depth or match.group(2) == "mode prove":
            kept.append(line)
        elif match.group(2).startswith("smtbmc"):
            kept.append((match.group(1) or "") + "abc pdr")
        continue
    if stepped:
        line = re.sub(r" -D \w+_INVARIANTS\b", "", line)
    kept.append(line)
open(path, "w").write("\n".join(kept))' "$copy/dv/formal/$job.sby" "$depth"
    log=$copy/sby.log
    (cd "$copy/dv/formal" && timeout "$(($(job_limit "$copy/dv/formal/$job.sby") + 60))" sby -f -d "$copy/work" "$job.sby" "$property") >"$log" 2>&1
    if grep -qE 'DONE \(FAIL|\(abc pdr\) returned FAIL' "$log"; then
      where=$(grep -oE 'failed assertion [^ ]+ at [^ ]+' "$log" | head -n 1 | sed -E 's/.* at ([^:]+:[0-9]+).*/\1/')
      echo "PASS mutant $number $property (failed at ${where:-an assertion} with the bug in $file)"
      passed=$((passed + 1))
    elif grep -q 'DONE (PASS' "$log"; then
      echo "FAIL mutant $number $property (proof passed with the bug, see $log)"
      failed=$((failed + 1))
    else
      echo "FAIL mutant $number $property (no decision, see $log)"
      failed=$((failed + 1))
    fi
  done <"$here/mutants.tsv"
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
fi

results=$build/results.txt
: >"$results"
running=0
for entry in "${proofs[@]}"; do
  # shellcheck disable=SC2086
  run_proof $entry >>"$results" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
for entry in "${proofs[@]}"; do
  property=${entry%% *}
  line=$(grep -E "^(PASS|FAIL) $property " "$results")
  [ -n "$line" ] || line="FAIL $property (no result)"
  echo "$line"
  if [ "${line%% *}" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
