#!/usr/bin/env bash
# Deliberate test bugs, each on its own copy of the tree against its proof task
set -uo pipefail
cd "$(dirname "$0")/../.."

jobs=${JOBS:-$(nproc)}
sby=${SBY:-sby}
work=${BUILD:-build}/formal_bugs
table=formal/bugs/bugs.tsv

rm -rf "$work"
mkdir -p "$work"

# A row is caught only when sby fails the task with a trace from reset. An
# induction step that fails gives UNKNOWN and no such trace, so it is missed.
run_row() {
  local name=$1 run=$2 task=$3 patch=$4
  local copy=$work/$name
  local log=$work/$name.log
  local start=$SECONDS

  mkdir -p "$copy/dv"
  cp -r rtl formal "$copy/" && cp -r dv/macros "$copy/dv/"
  if ! patch -d "$copy" -p1 < "$patch" > "$log" 2>&1; then
    echo "MISSED $name: $patch does not apply, see $log"
    return
  fi

  (cd "$copy/formal" && "$sby" -f "$run.sby" $task) >> "$log" 2>&1
  local status
  status=$(awk '{ print $1; exit }' "$copy/formal/$run${task:+_$task}/status" 2>/dev/null)
  local failed
  failed=$(sed -n 's/.*failed assertion [^.]*\.\([^ ]*\) at .*/\1/p' "$log" | sort -u | paste -sd ' ' -)
  local seconds=$((SECONDS - start))

  if [ "$status" = FAIL ] && grep "counterexample trace" "$log" | grep -qv "\[induction\]"; then
    echo "caught $name by $run $task in $seconds s: $failed"
  else
    echo "MISSED $name by $run $task in $seconds s: sby ${status:-gave no status}, see $log"
  fi
}

rows=0
while IFS=$'\t' read -r name run task patch _; do
  rows=$((rows + 1))
  run_row "$name" "$run" "$task" "$patch" > "$work/$name.result" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
done < <(tail -n +2 "$table")
wait

cat "$work"/*.result 2>/dev/null
caught=$(cat "$work"/*.result 2>/dev/null | grep -c '^caught')
echo "deliberate bugs: $caught of $rows caught"
[ "$rows" -gt 0 ] && [ "$caught" = "$rows" ]
