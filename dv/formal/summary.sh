#!/usr/bin/env bash
# Sum up the proof results; a proof with no result line has failed
set -u
folder=$1
shift
passed=0
failed=0
known=0
cpu_total=0
printf '%-24s %-8s %-6s %-10s %-8s %s\n' proof result mode depth seconds cpu
for target in "$@"; do
  name=${target#formal-}
  line=$(cat "$folder/$name.result" 2>/dev/null)
  [ -n "$line" ] || line="$name MISSING unknown unknown 0 0"
  read -r _ verdict mode depth seconds cpu <<< "$line"
  cpu=${cpu:-0}
  cpu_total=$((cpu_total + cpu))
  printf '%-24s %-8s %-6s %-10s %-8s %s\n' "$name" "$verdict" "$mode" "$depth" "$seconds" "$cpu"
  case $verdict in
    PASS) passed=$((passed + 1)) ;;
    KNOWN) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

# The step at which each cover was first reached
covers=$(for target in "$@"; do cat "$folder/${target#formal-}.covers" 2>/dev/null; done)
if [ -n "$covers" ]; then
  echo
  printf '%-24s %-40s %s\n' proof cover step
  while read -r name cover step; do
    printf '%-24s %-40s %s\n' "$name" "${cover##*.}" "$step"
  done <<< "$covers"
fi

echo "CPU time of all proofs: $cpu_total s"
[ $known -gt 0 ] && echo "$known known failures"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
