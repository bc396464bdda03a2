#!/usr/bin/env bash
# Equivalence proof of one mutant of dv/mutants/mutants.tsv by eqy, from dv/mutants/<id>.eqy
set -u
cd "$(dirname "$0")/../.."

id=${1:?usage: dv/mutants/equiv.sh <mutant id>}
table=${TABLE:-dv/mutants/mutants.tsv}
config=dv/mutants/$id.eqy
work=build/equiv/$id
[ -f "$config" ] || { echo "equiv: no $config"; exit 1; }
IFS=$'\t' read -r _ file line _ _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "${file:-}" ] || { echo "equiv: $id is not in $table"; exit 1; }

# The mutated file goes where the eqy script reads it
rm -rf "$work"
mkdir -p "$work/$(dirname "$file")"
OLD=$old NEW=$new awk -v n="$line" -f dv/mutants/apply.awk "$file" > "$work/$file" ||
  { echo "equiv: the old text of $id is gone from $file"; exit 1; }

start=$SECONDS
if eqy -f -j "${JOBS:-2}" -d "$work/eqy" "$config" > "$work/eqy.log" 2>&1; then
  echo "PASS $id equivalent to the unchanged design in $((SECONDS - start)) s"
else
  tail -n 5 "$work/eqy.log"
  echo "FAIL $id not proved equivalent, see $work/eqy.log"
  exit 1
fi
