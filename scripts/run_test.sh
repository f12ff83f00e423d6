#!/usr/bin/env bash
# Run one test in its own folder and record PASS, FAIL or KNOWN in FOLDER/result,
# and its wall and CPU seconds in FOLDER/cpu
# usage: run_test.sh FOLDER NAME TIMEOUT_SECONDS -- COMMAND...
set -u

folder=$1
name=$2
timeout_seconds=$3
shift 3
[ "${1:-}" = "--" ] && shift

mkdir -p "$folder"
rm -f "$folder/result" "$folder/cpu"
cd "$folder" || exit 1
log="$folder/log"

start=$(date +%s)
timeout --kill-after=10 "$timeout_seconds" "$@" > "$log" 2>&1
code=$?
elapsed=$(( $(date +%s) - start ))

# CPU seconds of the test, from the times of this shell's children
times > "$folder/cpu"
cpu=$(awk 'NR == 2 {
  total = 0
  for (i = 1; i <= NF; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
  printf "%d\n", total + 0.5
}' "$folder/cpu")
echo "$elapsed $cpu" > "$folder/cpu"

build_regex=${KN_BUILD_ERROR_REGEX:-'^[^ ]+:[0-9]+: error: '}
if [ $code -eq 124 ] || [ $code -eq 137 ]; then
  status=FAIL
  reason="timeout after ${timeout_seconds} s"
elif [ $code -eq 126 ] || [ $code -eq 127 ]; then
  status=FAIL
  reason="cannot run: $(tail -n 1 "$log")"
elif grep -qE "$build_regex" "$log"; then
  status=FAIL
  reason="nobuild"
elif grep -qE 'TEST FAILED|^ERROR|^%Error' "$log"; then
  status=FAIL
  reason="failed (exit $code)"
elif [ $code -ne 0 ]; then
  status=FAIL
  reason="exit $code"
elif ! grep -q 'TEST PASSED' "$log"; then
  status=FAIL
  reason="no TEST PASSED line"
else
  status=PASS
  reason=""
fi

# A listed known failure does not fail the run but is still reported
if [ "$status" = FAIL ] && [ -f "${KN_KNOWN_FAILURES:-}" ]; then
  known=$(awk -v test="$name" '$1 == test { $1 = ""; sub(/^ /, ""); print; exit }' \
    "$KN_KNOWN_FAILURES")
  if [ -n "$known" ] || grep -qE "^$name([[:space:]]|\$)" "$KN_KNOWN_FAILURES"; then
    status=KNOWN
    reason="$reason; listed: $known"
  fi
fi

if [ "$status" = PASS ] && [ -f "${KN_KNOWN_FAILURES:-}" ] &&
  grep -qE "^$name([[:space:]]|\$)" "$KN_KNOWN_FAILURES"; then
  reason="passes, so it can leave the known failures"
fi

echo "$status $name $reason" > "$folder/result"
printf '%-6s %-36s %4d s %5d s CPU  %s\n' "$status" "$name" "$elapsed" "$cpu" "$reason"
[ "$status" != FAIL ]
