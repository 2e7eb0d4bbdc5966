#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the design with eqy, using proofs/ID.eqy.
set -euo pipefail

usage() {
  echo "usage: prove.sh ID [--table FILE] [--out DIR]" >&2
  exit 2
}

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
[ $# -ge 1 ] || usage
id=$1
shift
table=$here/mutants.tsv
out=$root/build/mutants/proofs
while [ $# -gt 0 ]; do
  case "$1" in
    --table) table=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    *) usage ;;
  esac
done

config=$here/proofs/$id.eqy
[ -f "$config" ] || { echo "$id: no proof at $config" >&2; exit 1; }
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "$id: not in $table" >&2; exit 1; }
IFS=$'\t' read -r _ _ file line old new _ <<<"$row"

# gold is the design, gate the copy with the fault
mkdir -p "$out"
out=$(cd "$out" && pwd)
work=$out/$id
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r "$root/rtl" "$work/gold/rtl"
cp -r "$root/rtl" "$work/gate/rtl"
python3 "$here/operators.py" apply "$work/gate/$file" "$line" "$old" "$new"
cmp -s "$work/gold/$file" "$work/gate/$file" && { echo "$id: the fault changed nothing" >&2; exit 1; }
cp "$config" "$work/$id.eqy"

# only a PASS summary is a proof; a failure, an error or a missing summary is not
status=0
(cd "$work" && eqy -f -d eqy "$id.eqy") > "$work/eqy.log" 2>&1 || status=$?
if [ "$status" -eq 0 ] && grep -q 'Successfully proved designs equivalent' "$work/eqy.log"; then
  echo "$id: equivalent"
  exit 0
fi
tail -n 20 "$work/eqy.log"
echo "$id: not proved (eqy exit $status)"
exit 1
