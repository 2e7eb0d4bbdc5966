#!/bin/sh
# Builds and checks the protocol models. Each model must pass with its default rules,
# and each variant with an earlier rule must reproduce its own counterexample.
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD:-${TMPDIR:-/tmp}/vgd_model}
limit=${MODEL_TIME_LIMIT:-300}
cc=${CC:-gcc}
# one checker thread keeps the state count of a failing variant the same from run to run
threads=${MODEL_THREADS:-1}
# runs to make (model_variant names, default all) and sizes set in each, as NAME=VALUE
only=${MODEL_ONLY:-}
sizes_all=${MODEL_SIZES:-}

for tool in rumur "$cc" timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "run_models: $tool not found (rumur comes from the Debian package rumur)" >&2
    exit 2
  fi
done
mkdir -p "$build" || exit 2

failures=0
matched=""
summary="$build/summary.txt"
printf '%-16s %-28s %-6s %12s %8s  %s\n' model variant result states seconds sizes > "$summary"

# run MODEL VARIANT EXPECTED [CONSTANT] [SIZES]
# EXPECTED is empty for a run that must pass, else a line the failing run must print
run() {
  model=$1
  variant=$2
  expected=$3
  constant=${4:-}
  sizes="${5:-} $sizes_all"
  name="${model}_${variant}"
  source="$build/$name.m"

  if [ -n "$only" ]; then
    case " $only " in
      *" $name "*) ;;
      *) return ;;
    esac
  fi
  matched="$matched $name"

  cp "$here/$model.m" "$source"
  if [ -n "$constant" ]; then
    sed -i "s/^  $constant : true;/  $constant : false;/" "$source"
    if ! grep -q "^  $constant : false;" "$source"; then
      echo "run_models: $model has no constant $constant" >&2
      failures=$((failures + 1))
      return
    fi
  fi
  for size in $sizes; do
    key=${size%%=*}
    value=${size#*=}
    sed -i "s/^  $key : [0-9]*;/  $key : $value;/" "$source"
    if ! grep -q "^  $key : $value;" "$source"; then
      echo "run_models: $model has no size $key" >&2
      failures=$((failures + 1))
      return
    fi
  done

  if ! rumur --threads "$threads" --deadlock-detection stuck --pack-state off --output "$build/$name.c" "$source" \
       > "$build/$name.gen" 2>&1; then
    echo "run_models: rumur failed on $name, see $build/$name.gen" >&2
    failures=$((failures + 1))
    return
  fi
  if ! "$cc" -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
       > "$build/$name.cc" 2>&1; then
    echo "run_models: compile failed on $name, see $build/$name.cc" >&2
    failures=$((failures + 1))
    return
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$name.log" | tail -n 1)

  if [ "$status" -eq 124 ]; then
    result=TIMEOUT
  elif [ -z "$expected" ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
      result=PASS
    else
      result=FAIL
    fi
  elif [ "$status" -ne 0 ] && grep -qF "$expected" "$build/$name.log"; then
    result=CEX
  else
    result=FAIL
  fi

  printf '%-16s %-28s %-6s %12s %8s  %s\n' "$model" "$variant" "$result" "${states:-?}" "$seconds" \
    "$(echo $sizes)" >> "$summary"
  case $result in
    PASS|CEX) ;;
    *)
      echo "run_models: $name $result, see $build/$name.log" >&2
      failures=$((failures + 1))
      ;;
  esac
}

run vgd_inval_msg default ""
run vgd_inval_msg stale_by_address \
  'invariant "no cached translation survives its invalidation completion" failed' \
  STALE_BY_REGION
run vgd_inval_msg release_all_waiters \
  'write lands in another page' \
  RELEASE_COVERED_ONLY
run vgd_inval_msg count_at_fill \
  'invariant "no write holds a translation after its invalidation completion" failed' \
  COUNT_AT_TAKE
run vgd_inval_msg retry_read_only_hit \
  'liveness property "every request completes" violated' \
  PERM_HIT_IS_MISS
# the model with two miss-table entries runs past the limit unless the replay is left out
run vgd_inval_msg two_entries "" "" "MISSES=2 REPLAY_LIMIT=0"

run vgd_inval_pipe default ""
run vgd_inval_pipe count_at_issue \
  'invariant "no write in flight under a translation whose invalidation has completed" failed' \
  COUNT_AT_READ
run vgd_inval_pipe keep_stale_install \
  'invariant "no cached translation survives its invalidation completion" failed' \
  DROP_STALE_INSTALL
run vgd_inval_pipe mark_sent_unowed \
  'sweep marks a request sent after it began' \
  MARK_SENT_ONCE
run vgd_inval_pipe mark_done_unowed \
  'sweep marks a fill whose request was sent after it began' \
  MARK_DONE_ONCE

for name in $only; do
  case " $matched " in
    *" $name "*) ;;
    *)
      echo "run_models: no run named $name" >&2
      failures=$((failures + 1))
      ;;
  esac
done

cat "$summary"
if [ "$failures" -ne 0 ]; then
  echo "run_models: $failures run(s) failed" >&2
  exit 1
fi
