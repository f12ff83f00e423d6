#!/usr/bin/env bash
# The CI run: lint, every test, the elaboration check, the proofs and the mutants
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
jobs=${CI_JOBS:-$(nproc)}
log_folder=$root/build/ci
mkdir -p "$log_folder"

passed=0
failed=0
known=0
failures=()

check() {
  local name=$1
  shift
  echo "=== $name"
  if "$@" 2>&1 | tee "$log_folder/$name.log"; [ "${PIPESTATUS[0]}" -eq 0 ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$name")
  fi
}

check lint make --no-print-directory lint

echo "=== test"
make --no-print-directory -j"$jobs" test 2>&1 | tee "$log_folder/test.log"
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log_folder/test.log" | tail -n 1)
if [ -z "$summary" ]; then
  failed=$((failed + 1))
  failures+=("test (no summary line)")
else
  read -r test_passed _ test_failed _ <<< "$summary"
  passed=$((passed + test_passed))
  failed=$((failed + test_failed))
  [ "$test_failed" -gt 0 ] && failures+=("$test_failed tests")
  test_known=$(grep -E '^[0-9]+ known failures$' "$log_folder/test.log" | awk '{ print $1 }')
  known=$((known + ${test_known:-0}))
fi

check elab make --no-print-directory elab
check formal make --no-print-directory formal FORMAL_JOBS="$jobs"
check mutants make --no-print-directory mutants-ci MUTANT_JOBS="$jobs"

echo "=== summary"
[ ${#failures[@]} -gt 0 ] && echo "failed: ${failures[*]}"
[ $known -gt 0 ] && echo "$known known failures"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
