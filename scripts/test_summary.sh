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

if [ $# -eq 0 ]; then
  echo "  no tests are defined"
  failed=1
fi
[ $known -gt 0 ] && echo "$known known failures"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
