#!/usr/bin/env bash
# The CI run: lint, tests, elaboration, coverage, proofs, mutants and the targets
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
jobs=${CI_JOBS:-$(nproc)}
log_folder=$root/build/ci
rm -rf "$log_folder"
mkdir -p "$log_folder"
run_start=$(date +%s)

passed=0
failed=0
known=0
failures=()
step_lines=()

# CPU seconds of every child the shell has waited for so far, in cpu. The
# builtin must run in this shell, since a subshell starts its own count.
cpu_now() {
  local file=$log_folder/times.$BASHPID
  times > "$file"
  cpu=$(awk 'NR == 2 {
    total = 0
    for (i = 1; i <= NF; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%d\n", total + 0.5
  }' "$file")
}

clock() {
  printf '%d:%02d:%02d' $(($1 / 3600)) $(($1 / 60 % 60)) $(($1 % 60))
}

record_step() {
  step_lines+=("$(printf '%-10s %9s %9s  %s' "$1" "$(clock "$2")" "$(clock "$3")" "${4:-}")")
}

# One step that passes or fails as a whole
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

# A step of tests, one check per test, from its summary lines
count_tests() {
  local name=$1
  local log=$2
  local summary test_passed test_failed test_known
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [ -z "$summary" ]; then
    failed=$((failed + 1))
    failures+=("$name (no summary line)")
    return
  fi
  read -r test_passed _ test_failed _ <<< "$summary"
  passed=$((passed + test_passed))
  failed=$((failed + test_failed))
  [ "$test_failed" -gt 0 ] && failures+=("$test_failed of $name")
  test_known=$(grep -E '^[0-9]+ known failures$' "$log" | tail -n 1 | awk '{ print $1 }')
  known=$((known + ${test_known:-0}))
}

timed() {
  local name=$1
  local kind=$2
  shift 2
  local start cpu_start
  start=$(date +%s)
  cpu_now
  cpu_start=$cpu
  if [ "$kind" = tests ]; then
    echo "=== $name"
    "$@" 2>&1 | tee "$log_folder/$name.log"
    count_tests "$name" "$log_folder/$name.log"
  else
    check "$name" "$@"
  fi
  cpu_now
  record_step "$name" $(($(date +%s) - start)) $((cpu - cpu_start))
}

# Free disk at the start and before the mutants, which need the most
echo "disk: $(df -Pk . | awk 'NR == 2 { printf "%.1f GB free", $4 / 1048576 }')"

timed lint check make --no-print-directory lint
timed test tests make --no-print-directory -j"$jobs" test
timed elab check make --no-print-directory elab

# The two performance runs take many minutes each. With eight or more jobs
# they run beside coverage, which takes six, so the end of the run does not
# wait on them alone. With fewer jobs they run last, because sharing two cores
# would stretch every test towards its wall-clock limit.
coverage_jobs=$((jobs < 6 ? jobs : 6))
if [ "$jobs" -ge 8 ]; then
  start=$(date +%s)
  cpu_now
  cpu_start=$cpu
  (
    make --no-print-directory -j2 targets > "$log_folder/targets.log" 2>&1
    cpu_now
    echo "$(($(date +%s) - start)) $cpu" > "$log_folder/targets.time"
  ) &
  targets_job=$!
  check coverage make --no-print-directory coverage COV_JOBS="$coverage_jobs"
  coverage_wall=$(($(date +%s) - start))
  wait "$targets_job"
  echo "=== targets (ran beside coverage)"
  cat "$log_folder/targets.log"
  count_tests targets "$log_folder/targets.log"

  # The targets' own CPU time comes from their subshell, because the shell may
  # reap it at any time while coverage runs
  targets_wall=0
  targets_cpu=0
  [ -f "$log_folder/targets.time" ] && read -r targets_wall targets_cpu < "$log_folder/targets.time"
  cpu_now
  record_step coverage "$coverage_wall" $((cpu - cpu_start - targets_cpu))
  record_step targets "$targets_wall" "$targets_cpu" "beside coverage"
  timed formal check make --no-print-directory formal FORMAL_JOBS="$jobs"
  echo "disk: $(df -Pk . | awk 'NR == 2 { printf "%.1f GB free", $4 / 1048576 }')"
  timed mutants check make --no-print-directory mutants-ci MUTANT_JOBS="$jobs" \
    MUTANT_BASELINE="$root/build/test"
else
  timed coverage check make --no-print-directory coverage COV_JOBS="$coverage_jobs"
  timed formal check make --no-print-directory formal FORMAL_JOBS="$jobs"
  echo "disk: $(df -Pk . | awk 'NR == 2 { printf "%.1f GB free", $4 / 1048576 }')"
  timed mutants check make --no-print-directory mutants-ci MUTANT_JOBS="$jobs" \
    MUTANT_BASELINE="$root/build/test"
  timed targets tests make --no-print-directory -j"$jobs" targets
fi

echo "=== summary"
cpu_now
printf '%-10s %9s %9s\n' step wall CPU
printf '%s\n' "${step_lines[@]}"
printf '%-10s %9s %9s  %s\n' total "$(clock $(($(date +%s) - run_start)))" \
  "$(clock "$cpu")" "on $jobs jobs"
[ ${#failures[@]} -gt 0 ] && echo "failed: ${failures[*]}"
[ $known -gt 0 ] && echo "$known known failures"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
