#!/usr/bin/env bash
# Draws one-line RTL faults into the mutant table. Later draws only add rows.
set -euo pipefail

usage() {
  cat <<'EOF'
usage: draw.sh --top-test NAME [--count N] [--seed S] [--tests FILE] [--table FILE] [--root DIR]
  --top-test  test named for units that have no unit test
  --tests     two columns, unit and test, for units with a unit test
  --count     rows to add, half on control lines (default 30)
  --seed      seed of the draw (default 1)
EOF
  exit 2
}

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=""
tests=""
top_test=""
count=30
seed=1

while [ $# -gt 0 ]; do
  case "$1" in
    --table) table=$2; shift 2 ;;
    --tests) tests=$2; shift 2 ;;
    --top-test) top_test=$2; shift 2 ;;
    --count) count=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --root) root=$(cd "$2" && pwd); shift 2 ;;
    *) usage ;;
  esac
done
[ -n "$top_test" ] || usage
table=${table:-$root/dv/mutants/mutants.tsv}

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

random_source() {
  openssl enc -aes-256-ctr -pass pass:"vgd-mutants-$seed-$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# candidate lines with every operator that applies
(cd "$root" && find rtl -mindepth 2 -name '*.sv' \
  ! -path 'rtl/pkg/*' ! -path 'rtl/if/*' ! -path 'rtl/lib/*' ! -path 'rtl/top/*' \
  ! -name '*checker*' ! -name '*bind*' | sort) > "$work/files"

python3 "$here/operators.py" candidates "$root" < "$work/files" > "$work/candidates"

# lines already in the table are not drawn again
if [ -f "$table" ]; then
  awk -F'\t' '!/^#/ && NR > 1 && $1 != "id" { print $3 ":" $4 }' "$table" | sort -u > "$work/taken"
else
  : > "$work/taken"
fi
awk -F'\t' 'FILENAME == ARGV[1] { taken[$1] = 1; next } !(($2 ":" $3) in taken)' "$work/taken" "$work/candidates" \
  > "$work/open"

control=$(( (count + 1) / 2 ))
data=$(( count - control ))
{
  awk -F'\t' '$4 == "control"' "$work/open" | shuf --random-source=<(random_source control) -n "$control"
  awk -F'\t' '$4 == "data"' "$work/open" | shuf --random-source=<(random_source data) -n "$data"
} > "$work/drawn"

if [ ! -s "$table" ]; then
  {
    printf '# Deliberate test bugs. Each row is one fault applied by run.sh to a copy of the\n'
    printf '# repository, never to the design itself. Rows are added by draw.sh and leave\n'
    printf '# only when their line no longer builds or no longer exists.\n'
    printf 'id\tunit\tfile\tline\told\tnew\toperator\tlogic\ttest\n'
  } > "$table"
fi
next_id=$(awk -F'\t' '!/^#/ && $1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")

python3 "$here/operators.py" mutate "$root" "$next_id" "$seed" "$top_test" "${tests:-}" < "$work/drawn" >> "$table"

added=$(wc -l < "$work/drawn")
echo "drew $added rows into $table"
[ "$added" -eq "$count" ] || { echo "only $added candidate lines were left for $count rows" >&2; exit 1; }
