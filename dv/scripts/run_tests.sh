#!/usr/bin/env bash
# Run each named test as make test-<name> and print the summary line
set -u
cd "$(dirname "$0")/../.."
logs=build/logs
mkdir -p "$logs"
rm -f "$logs"/*.status

# Tests run in parallel, each writing its log and exit status
printf '%s\n' "$@" | xargs -r -P "${JOBS:-2}" -I{} sh -c \
  'make --no-print-directory test-$1 >'"$logs"'/$1.log 2>&1; echo $? >'"$logs"'/$1.status' _ {}

passed=0
failed=0
known_lines=()
for name in "$@"; do
  reason=$(awk -v name="$name" '$1 == name && /#/ { sub(/^[^#]*#[ \t]*/, ""); print; exit }' \
    dv/known_failures.txt 2>/dev/null)
  status=$(cat "$logs/$name.status" 2>/dev/null || echo missing)
  if [ "$status" = 0 ]; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      known_lines+=("known failure now passes: $name")
    else
      echo "PASS $name"
    fi
  elif [ -n "$reason" ]; then
    known_lines+=("known failure: $name ($reason)")
  else
    failed=$((failed + 1))
    echo "FAIL $name (see $logs/$name.log)"
  fi
done

for line in "${known_lines[@]}"; do
  echo "$line"
done
echo "$passed passed, $failed failed"
[ "$failed" = 0 ]
