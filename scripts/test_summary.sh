#!/usr/bin/env bash
# Summarize the results of the named tests; a test without a result failed
set -u
folder=$1
shift

passed=0
failed=0
known=0
echo "Test results:"
for name in "$@"; do
  if [ -f "$folder/$name/result" ]; then
    read -r status _ reason < "$folder/$name/result"
  else
    status=FAIL
    reason="no result (the test did not run)"
  fi
  case $status in
    PASS) passed=$((passed + 1)) ;;
    KNOWN) known=$((known + 1)) ;;
    *) status=FAIL; failed=$((failed + 1)) ;;
  esac
  printf '  %-6s %-36s %s\n' "$status" "$name" "$reason"
done

# Slowest tests by CPU time, since they must fit TEST_TIMEOUT on one core
slowest=$(for name in "$@"; do
  if [ -f "$folder/$name/cpu" ]; then
    read -r wall cpu < "$folder/$name/cpu"
    printf '%6d %6d  %s\n' "$cpu" "$wall" "$name"
  fi
done | sort -rn | head -n 5)
if [ -n "$slowest" ]; then
  echo "Slowest tests (CPU s, wall s):"
  echo "$slowest"
  total=$(for name in "$@"; do cat "$folder/$name/cpu" 2>/dev/null; done |
    awk '{ total += $2 } END { print total + 0 }')
  echo "CPU time of the tests: $total s"
fi

if [ $# -eq 0 ]; then
  echo "  no tests are defined"
  failed=1
fi
[ $known -gt 0 ] && echo "$known known failures"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
