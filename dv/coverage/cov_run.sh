#!/usr/bin/env bash
# Run the coverage tests, merge and judge them, and print the verdict with the run's cost
# usage: cov_run.sh ROOT COVERAGE_FOLDER JOBS "TOP_TESTS_KEPT" TESTS...
set -u

root=$1
folder=$2
jobs=$3
keep=$4
shift 4
here=$root/dv/coverage

"$here/check_tools.sh" || { echo "coverage: FAILED, a tool is missing"; exit 1; }
rm -rf "$folder/build" "$folder/test" "$folder/report"
mkdir -p "$folder"

# The inner make and the report are timed together. GNU time counts the CPU
# time of every process that was waited for below it, which takes in each
# build and run, since make and the test scripts wait for their children.
start=$(date +%s)
/usr/bin/time -o "$folder/time.txt" -f '%e %U %S' \
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C "$root" -k -j"$jobs" KN_COVERAGE=1 BUILD="$folder" \
  COV_TOP_KEEP="$keep" "$@"
echo "coverage: tests took $(($(date +%s) - start)) s of wall time at -j$jobs"

"$root/scripts/test_summary.sh" "$folder/test" "$@" > "$folder/summary.txt"
status=$?
cat "$folder/summary.txt"
/usr/bin/time -a -o "$folder/time.txt" -f '%e %U %S' \
  python3 "$here/cov_report.py" --root "$root" --runs "$folder/test" --out "$folder/report" \
  --exclusions "$here/exclusions.tsv" --fifo-misses "$here/fifo_misses.tsv" "$@" || status=1

# Cost: the sum of both timed steps
read -r wall user system < <(awk '/^[0-9.]+ [0-9.]+ [0-9.]+$/ { w += $1; u += $2; s += $3 }
  END { printf "%d %d %d\n", w, u, s }' "$folder/time.txt")
cpu=$((user + system))
load=$(cut -d' ' -f1-3 /proc/loadavg)
figures=$(cat "$folder/report/figures.txt" 2> /dev/null || echo "no figures")
tests=$(tail -n 1 "$folder/summary.txt")
cost="$wall s wall, $cpu CPU-s ($((cpu / 60)) CPU-min) at -j$jobs, load $load at the end"
if [ "$status" -eq 0 ] && [ -n "$wall" ]; then
  echo "coverage: PASSED | $figures | tests $tests | $cost"
else
  echo "coverage: FAILED | $figures | tests $tests | $cost"
  exit 1
fi
