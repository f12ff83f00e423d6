#!/usr/bin/env bash
# Run one proof or cover task and write its one-line result
#
# Usage: run_proof.sh OUT_DIR NAME SBY_FILE [TASK]
# The result line is "NAME STATUS MODE DEPTH SECONDS CPU_SECONDS". Only PASS passes; a
# FAIL listed in known_failures.txt counts as KNOWN. A missing tool, an
# elaboration error, an undecided proof or the time limit is a failure. A
# cover task passes only when every cover statement is reached within its
# depth, and NAME.covers then lists each one with the step that reached it.
set -u
out=$1
name=$2
sby_file=$3
task=${4:-}
limit=${FORMAL_TIMEOUT:-900}
here=$(cd "$(dirname "$sby_file")" && pwd)
known=$here/known_failures.txt

rm -rf "$out" "$out.covers"
mkdir -p "$(dirname "$out")"
start=$(date +%s)
# CPU time of the solver and every step under it, user plus system
TIMEFORMAT='%U %S'
cpu_times=$( { time (cd "$here" && timeout "$limit" sby -f -d "$out" "$(basename "$sby_file")" \
  $task > "$out.log" 2>&1; echo $? > "$out.code"); } 2>&1)
code=$(cat "$out.code" 2>/dev/null || echo 1)
rm -f "$out.code"
seconds=$(($(date +%s) - start))
cpu=$(awk '{ printf "%d", $1 + $2 + 0.5 }' <<< "$cpu_times")

status=ERROR
if [ $code -eq 124 ]; then
  status=TIMEOUT
elif [ -f "$out/status" ]; then
  status=$(awk 'NR == 1 { print $1 }' "$out/status")
fi

mode=$(awk '$1 == "mode" { print $2; exit }' "$out/config.sby" 2>/dev/null)
depth=$(awk '$1 == "depth" { print $2; exit }' "$out/config.sby" 2>/dev/null)
case $mode in
  prove) depth=unbounded ;;
  "") mode=unknown; depth=unknown ;;
esac

# Covers: the step of each one reached; the count must match the design's
if [ "$mode" = cover ]; then
  sed -n 's/.*Reached cover statement in step \([0-9]*\) at [^:]*: *\([^ ]*\)$/\1 \2/p' \
    "$out.log" | sort -n -k1,1 | awk -v name="$name" '!seen[$2]++ { print name, $2, $1 }' > "$out.covers"
  reached=$(wc -l < "$out.covers")
  total=$(grep -c 'FLAVOR "cover"' "$out/model/design.il" 2>/dev/null)
  total=${total:-0}
  if [ "$status" = PASS ] && { [ "$total" -eq 0 ] || [ "$reached" -lt "$total" ]; }; then
    status=MISMATCH
  fi
  sed -n 's/.*Unreached cover statement at [^:]*: *\([^ ]*\)$/\1/p' "$out.log" |
    sort -u | awk -v name="$name" '{ print name, $1, "unreached" }' >> "$out.covers"
fi

verdict=$status
if [ "$status" = FAIL ] && grep -qE "^$name( |$)" "$known" 2>/dev/null; then
  verdict=KNOWN
fi
echo "$name $verdict $mode $depth $seconds $cpu" > "$out.result"
echo "formal $name: $verdict ($mode, depth $depth, ${seconds} s, ${cpu} s CPU)"
if [ "$verdict" != PASS ] && [ "$verdict" != KNOWN ]; then
  grep -E "failed assertion|unreached|ERROR|error:" "$out.log" | head -n 8
  exit 1
fi
