#!/usr/bin/env bash
# Applies each mutant to its own copy of the repository and runs its test.
set -euo pipefail

usage() {
  cat <<'EOF'
usage: run.sh [--units "atc regs"] [--ids "m1 m7"] [--jobs N] [--wall SECONDS]
              [--table FILE] [--root DIR] [--out DIR] [--keep]
  --units  run the rows of these units only (default: every row)
  --ids    run these rows only
  --jobs   copies built and run at once (default: nproc), two compile jobs each
  --wall   wall-clock limit of one build and test; reaching it is no kill (default 300)
  --keep   keep the copies under the output directory
The test column is a script, followed by the variant or test it should run.
Each row prints killed, survived, equivalent, waived, build-error, line-gone, time-out
or baseline-fail. A survivor with an eqy proof in proofs/ID.eqy is equivalent when
prove.sh proves it. Killed, equivalent and waived rows pass, survivors, time-outs and
baseline failures fail, and rows that no longer build or whose line is gone must leave
the table.
EOF
  exit 2
}

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=""
out=""
units=""
ids=""
jobs=$(nproc)
wall=300
keep=0

while [ $# -gt 0 ]; do
  case "$1" in
    --units) units=$2; shift 2 ;;
    --ids) ids=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --wall) wall=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    --root) root=$(cd "$2" && pwd); shift 2 ;;
    --out) out=$2; shift 2 ;;
    --keep) keep=1; shift ;;
    *) usage ;;
  esac
done
table=${table:-$root/dv/mutants/mutants.tsv}
waivers=$(dirname "$table")/waivers.tsv
out=${out:-$root/build/mutants}

[ -f "$table" ] || { echo "no mutant table at $table" >&2; exit 1; }
if [ -f "$waivers" ]; then
  awk -F'\t' '!/^#/ && NF > 0 && (NF < 2 || $2 == "") { bad = 1 } END { exit bad }' "$waivers" ||
    { echo "every waiver needs a reason in its second column" >&2; exit 1; }
  [ "$(grep -cv '^#' "$waivers" || true)" -le 2 ] || { echo "more than two mutants waived" >&2; exit 1; }
fi

rm -rf "$out"
mkdir -p "$out"
# the tests change folder before they build
out=$(cd "$out" && pwd)

# selected rows
awk -F'\t' -v units=" $units " -v ids=" $ids " '
  $1 ~ /^m[0-9]+$/ && (units == "  " || index(units, " " $2 " ")) && (ids == "  " || index(ids, " " $1 " "))
' "$table" > "$out/rows"
[ -s "$out/rows" ] || { echo "no rows selected"; echo "0 passed, 1 failed"; exit 1; }
cut -f9 "$out/rows" | sort -u > "$out/tests"

# every copy is taken from one snapshot, so edits made during the run are not mixed in
rsync -a --exclude /build --exclude /.git "$root"/ "$out/source"/
copy_tree() {
  mkdir -p "$1"
  rsync -a "$out/source"/ "$1"/
}

# one compiler cache for every copy; the baselines fill it before their mutants build
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
copy_jobs=2
[ "$jobs" -ge 2 ] || copy_jobs=1

# file name of a test column, spaces included
test_name() {
  echo "$1" | tr '/. ' '___'
}

# build and test in a copy, leaving one word in NAME.result
run_copy() {
  local name=$1 test=$2 dir=$out/$1 status
  local log=$out/$name.log
  # shellcheck disable=SC2086
  (cd "$dir" && JOBS=$copy_jobs BUILD_DIR=$dir/build/test timeout --kill-after=10 "$wall" bash $test) > "$log" 2>&1 &&
    status=0 || status=$?
  if [ "$status" -eq 0 ]; then
    echo pass
  elif [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo time-out
  elif [ -z "$(find "$dir/build/test" -type f -name 'tb_*' -perm -u+x 2>/dev/null)" ]; then
    echo build-error
  else
    echo fail
  fi > "$out/$name.result"
  [ "$keep" -eq 1 ] || rm -rf "$dir"
}

baseline_job() {
  local test=$1 name
  name=baseline-$(test_name "$test")
  copy_tree "$out/$name"
  run_copy "$name" "$test"
}

mutant_job() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  copy_tree "$out/$id"
  if ! python3 "$here/operators.py" apply "$out/$id/$file" "$line" "$old" "$new" 2> "$out/$id.apply.log"; then
    echo line-gone > "$out/$id.result"
    [ "$keep" -eq 1 ] || rm -rf "${out:?}/$id"
    return
  fi
  run_copy "$id" "$test"
}

# Baselines and mutants share one pool of jobs. A mutant starts only once the
# baseline of its test has finished, because its build then finds the unchanged
# files of that testbench in the compiler cache.
running=0
slot() {
  while [ "$running" -ge "$jobs" ]; do
    wait -n || true
    running=$((running - 1))
  done
  running=$((running + 1))
}
while read -r test; do
  slot
  baseline_job "$test" &
done < "$out/tests"
pending=$(cat "$out/rows")
while [ -n "$pending" ]; do
  waiting=""
  started=0
  while IFS=$'\t' read -r id unit file line old new operator logic test; do
    if [ "$started" -eq 0 ] && { [ -e "$out/baseline-$(test_name "$test").result" ] || [ -z "$(jobs -pr)" ]; }; then
      slot
      mutant_job "$id" "$file" "$line" "$old" "$new" "$test" &
      started=1
    else
      waiting+="$id"$'\t'"$unit"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$operator"$'\t'"$logic"$'\t'"$test"$'\n'
    fi
  done <<< "$pending"
  pending=${waiting%$'\n'}
  if [ "$started" -eq 0 ] && [ -n "$pending" ]; then
    wait -n || true
    running=$((running - 1))
  fi
done
wait

# one line a row
passed=0
failed=0
printf 'id\tunit\tlogic\toperator\ttest\tresult\tdetail\n' > "$out/results.tsv"
while IFS=$'\t' read -r id unit file line old new operator logic test; do
  base=$(cat "$out/baseline-$(test_name "$test").result" 2>/dev/null || echo missing)
  result=$(cat "$out/$id.result" 2>/dev/null || echo missing)
  detail=""
  case "$result" in
    fail) result=killed
          detail=$(grep -m1 -E '^FAIL|Assertion failed|%Error|watchdog|Segmentation|Aborted' "$out/$id.log" || true) ;;
    pass) result=survived ;;
    time-out) detail=$(grep -m1 -E '^FAIL' "$out/$id.log" | sed 's/^/after /' || true) ;;
    line-gone) detail=$(cat "$out/$id.apply.log") ;;
  esac
  if [ "$base" != pass ] && [ "$result" != line-gone ]; then
    result=baseline-fail
    detail="$test: $base unmutated"
  fi
  if [ "$result" = survived ] && [ -f "$here/proofs/$id.eqy" ]; then
    if "$here/prove.sh" "$id" --table "$table" --out "$out/proofs" > "$out/$id.proof.log" 2>&1; then
      result=equivalent
    fi
    detail=$(tail -n 1 "$out/$id.proof.log")
  fi
  if [ "$result" = survived ] && [ -f "$waivers" ] &&
     awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers"; then
    result=waived
  fi
  case "$result" in
    killed | equivalent | waived) passed=$((passed + 1)) ;;
    build-error | line-gone) ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$logic" "$operator" "$test" "$result" "${detail:0:120}" |
    tee -a "$out/results.tsv"
done < "$out/rows"

[ "$keep" -eq 1 ] || rm -rf "$out/source"
gone=$(awk -F'\t' '$6 == "build-error" || $6 == "line-gone" { print $1 }' "$out/results.tsv" | tr '\n' ' ')
[ -z "$gone" ] || echo "rows to take out of the table: $gone"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
