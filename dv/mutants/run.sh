#!/usr/bin/env bash
# Run every mutant of dv/mutants/mutants.tsv against its test, each on its own copy of the tree
set -u
cd "$(dirname "$0")/../.."

table=${TABLE:-dv/mutants/mutants.tsv}
waivers=${WAIVERS:-dv/mutants/waivers.txt}
work=${WORK:-build/mutants}
source=${SOURCE:-head}
limit=${TIMEOUT:-1800}
verilator=$(command -v "${VERILATOR:-verilator}") || { echo "mutants: no verilator"; exit 1; }

# One mutant, or the unchanged tree when the id is base-<test>
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$work/$id
  [ -n "$id" ] || return
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -a "$work/base" "$dir/tree"

  # The old text is looked for on its own line first, then on the nearest
  # line that holds it, since edits elsewhere in the file shift line numbers
  if [ "$file" != - ]; then
    if ! OLD=$old NEW=$new awk -v n="$line" -v moved="$dir/moved" -f dv/mutants/apply.awk \
        "$dir/tree/$file" > "$dir/mutated.sv"; then
      echo "line gone" > "$dir/result"
      return
    fi
    mv "$dir/mutated.sv" "$dir/tree/$file"
  fi

  # Verilator leaves a marker when it fails, so a build error is never taken for a kill
  printf '#!/bin/sh\n"%s" "$@" || { touch "%s"; exit 1; }\n' "$verilator" \
    "$(pwd)/$dir/build-failed" > "$dir/verilator"
  chmod +x "$dir/verilator"

  # Verilator makes only the last level of --Mdir
  mkdir -p "$dir"/tree/build/{core,decomp,desc,fenc,mult,pad,rdma,ram,tile,wdma}

  local start=$SECONDS status
  timeout --kill-after=10 "$limit" make --no-print-directory -C "$dir/tree" "test-$test" \
    VERILATOR="$(pwd)/$dir/verilator" > "$dir/log" 2>&1
  status=$?
  if [ -e "$dir/build-failed" ]; then
    echo "no build" > "$dir/result"
  elif [ "$status" = 124 ] || [ "$status" = 137 ]; then
    echo "time-out" > "$dir/result"
  elif [ "$status" = 0 ]; then
    echo "survived" > "$dir/result"
  elif grep -q -E 'Segmentation fault|core dumped' "$dir/log"; then
    echo "crash" > "$dir/result"
  else
    echo "killed" > "$dir/result"
  fi
  echo "$((SECONDS - start))" > "$dir/seconds"
}

if [ "${1:-}" = one ]; then
  IFS=$'\t' read -r -a job < <(sed -n "$2p" "$work/jobs.tsv")
  run_one "${job[@]}"
  exit 0
fi

[ -f "$table" ] || { echo "mutants: no table $table"; exit 1; }
[ -n "$work" ] || { echo "mutants: WORK is empty"; exit 1; }

# Waivers: id and reason, at most two
declare -A waived=()
waiver_count=0
if [ -f "$waivers" ]; then
  while read -r id reason; do
    case "$id" in '' | '#'*) continue ;; esac
    [ -n "$reason" ] || { echo "mutants: waiver $id has no reason"; exit 1; }
    waived[$id]=$reason
    waiver_count=$((waiver_count + 1))
  done < "$waivers"
fi
if [ "$waiver_count" -gt 2 ]; then
  echo "mutants: $waiver_count waivers, at most two are allowed"
  exit 1
fi

# Pristine copy of the design and its tests
rm -rf "$work/base"
mkdir -p "$work/base"
case "$source" in
  head) git archive HEAD | tar -x -C "$work/base" ;;
  worktree) git ls-files -z -c -o --exclude-standard | tar -c --null -T - | tar -x -C "$work/base" ;;
  *) cp -a "$source"/. "$work/base" ;;
esac || { echo "mutants: cannot copy $source"; exit 1; }

# Rows, and one unchanged run per test so a test that fails anyway credits no kill
rows=$(awk -F'\t' '!/^#/ && $1 != "id" && NF == 8' "$table")
if [ -n "${MUTANTS:-}" ]; then
  rows=$(echo "$rows" | awk -F'\t' -v keep=" $MUTANTS " 'index(keep, " " $1 " ")')
fi
tests=$(echo "$rows" | cut -f8 | sort -u)
jobs_file=$work/jobs.tsv
{
  for test in $tests; do
    printf 'base-%s\t-\t0\t-\t-\t%s\n' "$test" "$test"
  done
  echo "$rows" | awk -F'\t' -v OFS='\t' 'NF == 8 { print $1, $2, $3, $6, $7, $8 }'
} > "$jobs_file"

start=$SECONDS
seq "$(wc -l < "$jobs_file")" | xargs -r -P "${JOBS:-$(nproc)}" -I{} bash "$0" one {}

# Report
killed=0
survived=0
waived_count=0
failures=0
dropped=0
for test in $tests; do
  result=$(cat "$work/base-$test/result" 2>/dev/null || echo "no result")
  if [ "$result" != survived ]; then
    echo "BASE $test: the unchanged tree gives '$result', see $work/base-$test/log"
    failures=$((failures + 1))
  fi
done
while IFS=$'\t' read -r id file line class operator old new test; do
  [ -n "$id" ] || continue
  result=$(cat "$work/$id/result" 2>/dev/null || echo "no result")
  seconds=$(cat "$work/$id/seconds" 2>/dev/null || echo -)
  note=""
  if [ -f "$work/$id/moved" ]; then
    note=" (now line $(cat "$work/$id/moved"))"
  fi
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    survived)
      if [ -n "${waived[$id]:-}" ]; then
        waived_count=$((waived_count + 1))
        note="$note (waived)"
      else
        survived=$((survived + 1))
      fi
      ;;
    "line gone" | "no build") dropped=$((dropped + 1)); note="$note (leaves the table)" ;;
    *) failures=$((failures + 1)) ;;
  esac
  printf '%-4s %-10s %-26s %-7s %-16s %-14s %4ss%s\n' "$id" "$result" "$file:$line" "$class" \
    "$operator" "$test" "$seconds" "$note"
done <<< "$rows"

echo "$killed killed, $survived survived, $waived_count waived, $dropped dropped," \
  "$failures failed in $((SECONDS - start)) s"
[ "$survived" = 0 ] && [ "$failures" = 0 ]
