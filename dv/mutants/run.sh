#!/usr/bin/env bash
# Applies each mutant to its own copy of the repository and runs its test.
set -euo pipefail

usage() {
  cat <<'EOF'
usage: run.sh [--units "atc inb"] [--ids "m1 m7"] [--table FILE] [--root DIR] [--out DIR]
              [--build CMD] [--test CMD] [--cycles N] [--wall SECONDS] [--keep]
  --build   run in the copy before the test; a failure is a build error, not a kill
            (default: make sim-build)
  --test    run in the copy; {test} and {cycles} are substituted
            (default: make sim-test TEST={test} MAX_CYCLES={cycles})
  --cycles  cycle watchdog handed to the test (default 2000000)
  --wall    wall-clock limit of one test in seconds; reaching it is no kill (default 1200)
EOF
  exit 2
}

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=""
out=""
units=""
ids=""
build_cmd=${MUTANT_BUILD:-"make sim-build"}
test_cmd=${MUTANT_TEST:-"make sim-test TEST={test} MAX_CYCLES={cycles}"}
cycles=2000000
wall=1200
keep=0

while [ $# -gt 0 ]; do
  case "$1" in
    --units) units=$2; shift 2 ;;
    --ids) ids=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    --root) root=$(cd "$2" && pwd); shift 2 ;;
    --out) out=$2; shift 2 ;;
    --build) build_cmd=$2; shift 2 ;;
    --test) test_cmd=$2; shift 2 ;;
    --cycles) cycles=$2; shift 2 ;;
    --wall) wall=$2; shift 2 ;;
    --keep) keep=1; shift ;;
    *) usage ;;
  esac
done
table=${table:-$root/dv/mutants/mutants.tsv}
out=${out:-$root/build/mutants}
waivers=$(dirname "$table")/waivers.tsv

[ -f "$table" ] || { echo "no mutant table at $table" >&2; exit 1; }
if [ -f "$waivers" ]; then
  awk -F'\t' '!/^#/ && NF > 0 && ($2 == "" || NF < 2) { bad = 1 } END { exit bad }' "$waivers" ||
    { echo "every waiver needs a reason in its second column" >&2; exit 1; }
  [ "$(grep -cv '^#' "$waivers" || true)" -le 2 ] || { echo "more than two mutants waived" >&2; exit 1; }
fi
mkdir -p "$out"
results="$out/results.tsv"
printf 'id\tunit\ttest\tresult\n' > "$results"

selected() {
  local id=$1 unit=$2
  if [ -n "$units" ] && [[ " $units " != *" $unit "* ]]; then return 1; fi
  if [ -n "$ids" ] && [[ " $ids " != *" $id "* ]]; then return 1; fi
  return 0
}

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  rsync -a --exclude /build --exclude /.git "$root"/ "$1"/
}

run_test() {
  local dir=$1 test=$2 log=$3
  local command=${test_cmd//\{test\}/$test}
  command=${command//\{cycles\}/$cycles}
  (cd "$dir" && timeout "$wall" bash -c "$command") > "$log" 2>&1
}

# the named test must pass unmutated before a failure can count as a kill
declare -A baseline
check_baseline() {
  local test=$1
  [ -n "${baseline[$test]:-}" ] && return
  local dir="$out/baseline"
  copy_tree "$dir"
  if ! (cd "$dir" && bash -c "$build_cmd") > "$out/baseline-build.log" 2>&1; then
    baseline[$test]=build-error
  elif run_test "$dir" "$test" "$out/baseline-$test.log"; then
    baseline[$test]=pass
  else
    baseline[$test]=fail
  fi
  echo "baseline $test: ${baseline[$test]}"
}

killed=0
survived=0
undecided=0
while IFS=$'\t' read -r id unit file line old new operator logic test; do
  [[ "$id" =~ ^m[0-9]+$ ]] || continue
  selected "$id" "$unit" || continue

  check_baseline "$test"
  result=""
  if [ "${baseline[$test]}" != pass ]; then
    result="not-run:baseline-${baseline[$test]}"
  else
    dir="$out/$id"
    copy_tree "$dir"
    if ! python3 "$here/operators.py" apply "$dir/$file" "$line" "$old" "$new" 2> "$out/$id.apply.log"; then
      result="not-run:line-gone"
    elif ! (cd "$dir" && bash -c "$build_cmd") > "$out/$id.build.log" 2>&1; then
      result="not-run:build-error"
    else
      set +e
      run_test "$dir" "$test" "$out/$id.test.log"
      status=$?
      set -e
      if [ "$status" -eq 0 ]; then
        result=survived
      elif [ "$status" -eq 124 ]; then
        result="not-run:wall-clock"
      else
        result=killed
      fi
    fi
    [ "$keep" -eq 1 ] || rm -rf "$dir"
  fi

  if [ "$result" = survived ] && [ -f "$waivers" ] && awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers"; then
    result=waived
  fi
  case "$result" in
    killed | waived) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) undecided=$((undecided + 1)) ;;
  esac
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$result" | tee -a "$results"
done < "$table"
[ "$keep" -eq 1 ] || rm -rf "$out/baseline"

echo "mutants: $killed killed or waived, $survived survived, $undecided not decided"
echo "$killed passed, $((survived + undecided)) failed"
[ "$survived" -eq 0 ] && [ "$undecided" -eq 0 ] && [ $((killed + survived + undecided)) -gt 0 ]
