#!/usr/bin/env bash
# Deliberate test bug: patch a copy of the design and the model, run one test
# there, and pass only if that test fails with the named check
# usage: test_bug.sh PATCH TEST CAUGHT_REGEX [NOT_REGEX]
#
# NOT_REGEX names checks that must stay quiet, so that the run shows which
# check catches the bug. Nothing in the tree itself is changed.
set -u

patch_file=$1
test_name=$2
caught=$3
quiet=${4:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
copy=$PWD/copy

rm -rf "$copy"
mkdir -p "$copy"
for name in rtl dv tools scripts syn flow Makefile; do
  [ -e "$root/$name" ] && cp -a "$root/$name" "$copy/"
done
if ! patch -d "$copy" -p1 --quiet < "$patch_file"; then
  echo "ERROR: $patch_file does not apply"
  exit 1
fi

# The copy's make must not take this make's variables, such as BUILD
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s --no-print-directory -C "$copy" "$test_name" \
  BUILD="$copy/build" > make.log 2>&1
log=$copy/build/test/$test_name/log
result=$(cat "$copy/build/test/$test_name/result" 2>/dev/null || echo "none")
echo "patched $test_name: $result"

if [ "${result%% *}" != FAIL ]; then
  echo "TEST FAILED: the patched copy did not fail $test_name"
elif ! grep -qE "$caught" "$log"; then
  grep -m 5 -E 'mismatch' "$log" | sed 's/^/  seen: /'
  echo "TEST FAILED: $test_name failed, but not with: $caught"
elif [ -n "$quiet" ] && grep -qE "$quiet" "$log"; then
  grep -m 5 -E "$quiet" "$log" | sed 's/^/  seen: /'
  echo "TEST FAILED: $test_name also failed with: $quiet"
else
  grep -m 3 -E "$caught" "$log" | sed 's/^/  seen: /'
  echo "TEST PASSED: the patched copy fails $test_name with the expected check"
fi
