#!/usr/bin/env bash
# Draws one-line RTL faults into the mutant table. Later draws only add rows.
set -euo pipefail

usage() {
  cat <<'EOF'
usage: draw.sh [--seed S] [--count N] [--units "regs ring"] [--only UNIT=FILE,FILE]
               [--tests FILE] [--top-test NAME] [--commit REV] [--table FILE] [--root DIR]
  --seed      seed of the draw (default 1)
  --count     rows to add, half on control lines and half on datapath lines (default 30)
  --units     units to draw from (default: every unit under rtl/ with RTL files)
  --only      draw the lines of UNIT from these files alone; may be repeated
  --tests     two columns, unit and test, overriding dv/unit/UNIT/run.sh
  --top-test  test for a unit that has neither a unit test nor a --tests row
  --commit    draw from this commit of the repository rather than the work tree
Rows are shared out over the units in proportion to the lines of their files,
separately for control and datapath lines.
EOF
  exit 2
}

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=""
tests=""
top_test=""
commit=""
units=""
only=()
count=30
seed=1

command="dv/mutants/draw.sh $*"
while [ $# -gt 0 ]; do
  case "$1" in
    --table) table=$2; shift 2 ;;
    --tests) tests=$2; shift 2 ;;
    --top-test) top_test=$2; shift 2 ;;
    --commit) commit=$2; shift 2 ;;
    --units) units=$2; shift 2 ;;
    --only) only+=("$2"); shift 2 ;;
    --count) count=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --root) root=$(cd "$2" && pwd); shift 2 ;;
    *) usage ;;
  esac
done
table=${table:-$root/dv/mutants/mutants.tsv}

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# uncommitted edits are left out of a draw from a commit
if [ -n "$commit" ]; then
  commit=$(git -C "$root" rev-parse --verify "$commit^{commit}")
  mkdir "$work/tree"
  git -C "$root" archive "$commit" rtl dv/unit | tar -x -C "$work/tree"
  root=$work/tree
fi

random_source() {
  openssl enc -aes-256-ctr -pass pass:"vgd-mutants-$seed-$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# drawable files
(cd "$root" && find rtl -mindepth 2 -name '*.sv' \
  ! -path 'rtl/pkg/*' ! -path 'rtl/if/*' ! -path 'rtl/lib/*' ! -path 'rtl/top/*' \
  ! -name '*_pkg.sv' ! -name '*checker*' ! -name '*bind*' | sort) > "$work/all"
[ -n "$units" ] || units=$(cut -d/ -f2 "$work/all" | sort -u | tr '\n' ' ')
: > "$work/files"
for unit in $units; do
  keep=""
  for rule in "${only[@]}"; do
    [ "${rule%%=*}" = "$unit" ] && keep=${rule#*=}
  done
  if [ -n "$keep" ]; then
    for name in ${keep//,/ }; do
      grep -x "rtl/$unit/$name" "$work/all" >> "$work/files" || { echo "no file rtl/$unit/$name" >&2; exit 1; }
    done
  else
    grep "^rtl/$unit/" "$work/all" >> "$work/files" || { echo "no RTL files for unit $unit" >&2; exit 1; }
  fi
done

# test of each unit
: > "$work/tests"
for unit in $units; do
  test=""
  [ -n "$tests" ] && test=$(awk -F'\t' -v unit="$unit" '!/^#/ && $1 == unit { print $2 }' "$tests")
  [ -n "$test" ] || { [ -x "$root/dv/unit/$unit/run.sh" ] && test=dv/unit/$unit/run.sh; }
  [ -n "$test" ] || test=$top_test
  [ -n "$test" ] || { echo "no test for unit $unit" >&2; exit 1; }
  printf '%s\t%s\n' "$unit" "$test" >> "$work/tests"
done

python3 "$here/operators.py" candidates "$root" < "$work/files" > "$work/candidates"

# lines already in the table are not drawn again
if [ -f "$table" ]; then
  awk -F'\t' '!/^#/ && $1 ~ /^m[0-9]+$/ { print $3 ":" $4 }' "$table" | sort -u > "$work/taken"
else
  : > "$work/taken"
fi
awk -F'\t' 'FILENAME == ARGV[1] { taken[$1] = 1; next } !(($2 ":" $3) in taken)' "$work/taken" "$work/candidates" \
  > "$work/open"

# share of each unit by lines, largest remainder, capped by its open lines
(cd "$root" && xargs wc -l < "$work/files") | awk '$2 != "total" { split($2, part, "/"); print part[2] "\t" $1 }' \
  > "$work/sizes"
share() {
  python3 - "$1" "$2" "$work/sizes" "$work/open" <<'EOF'
import sys
logic, rows = sys.argv[1], int(sys.argv[2])
size, room = {}, {}
for line in open(sys.argv[3]):
    unit, lines = line.split()
    size[unit] = size.get(unit, 0) + int(lines)
for line in open(sys.argv[4]):
    fields = line.split("\t")
    if fields[3] == logic:
        room[fields[0]] = room.get(fields[0], 0) + 1
quota = {unit: 0 for unit in size}
while rows > 0:
    open_units = [unit for unit in size if quota[unit] < room.get(unit, 0)]
    if not open_units:
        sys.exit(f"only {sum(quota.values())} open {logic} lines")
    total = sum(size[unit] for unit in open_units)
    exact = {unit: rows * size[unit] / total for unit in open_units}
    given = {unit: min(int(exact[unit]), room.get(unit, 0) - quota[unit]) for unit in open_units}
    left = rows - sum(given.values())
    for unit in sorted(open_units, key=lambda unit: (given[unit] - exact[unit], unit)):
        if left == 0:
            break
        if quota[unit] + given[unit] < room.get(unit, 0):
            given[unit] += 1
            left -= 1
    for unit in open_units:
        quota[unit] += given[unit]
    rows = left
for unit in sorted(quota):
    print(f"{unit}\t{quota[unit]}")
EOF
}

control=$(( (count + 1) / 2 ))
data=$(( count - control ))
: > "$work/drawn"
for logic in control data; do
  rows=$control
  [ "$logic" = data ] && rows=$data
  share "$logic" "$rows" > "$work/share-$logic"
  while IFS=$'\t' read -r unit rows; do
    [ "$rows" -gt 0 ] || continue
    awk -F'\t' -v unit="$unit" -v logic="$logic" '$1 == unit && $4 == logic' "$work/open" |
      shuf --random-source=<(random_source "$unit-$logic") -n "$rows" >> "$work/drawn"
  done < "$work/share-$logic"
done

if [ ! -s "$table" ]; then
  {
    printf '# Deliberate test bugs. Each row is one fault that run.sh applies to a copy of the\n'
    printf '# repository, never to the design itself. Rows are added by draw.sh and leave\n'
    printf '# only when their line no longer builds or no longer exists.\n'
    printf 'id\tunit\tfile\tline\told\tnew\toperator\tlogic\ttest\n'
  } > "$table"
fi
next_id=$(awk -F'\t' '!/^#/ && $1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")

python3 "$here/operators.py" mutate "$root" "$next_id" "$seed" "$work/tests" < "$work/drawn" > "$work/rows"
{
  printf '# drawn by %s%s\n' "$command" "${commit:+ (commit $commit)}"
  cat "$work/rows"
} >> "$table"

added=$(wc -l < "$work/rows")
echo "drew $added rows into $table"
[ "$added" -eq "$count" ] || { echo "only $added candidate lines were left for $count rows" >&2; exit 1; }
