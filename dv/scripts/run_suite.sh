#!/usr/bin/env bash
# Runs each named test target, then prints one result line per test with its
# wall and CPU seconds, and a closing count. Tests listed in
# dv/tests/known_failures.txt may fail without failing the suite; every other
# failure fails it.
set -u
cd "$(dirname "$0")/../.."
results=build/results
mkdir -p "$results"
rm -f "$results"/*.status "$results"/*.time "$results"/summary.txt

# SUITE_JOBS tests at a time, each building with TEST_JOBS compiler processes
# and the top-level builds with SUITE_TOP_JOBS
export SUITE_JOBS=${SUITE_JOBS:-$(nproc)}
export TEST_JOBS=${TEST_JOBS:-2}
export SUITE_TOP_JOBS=${SUITE_TOP_JOBS:-4}

# The tests of SUITE_CRITICAL (with their builds) are the longest path of the
# suite. They run at normal priority and every other test at nice 10, so
# that the critical ones are not slowed by the many short builds beside them.
export SUITE_CRITICAL=${SUITE_CRITICAL:-}

# The time of a test is that of its make target, so a build shared under a
# lock is charged to the test that made it
run_one() {
  local name=$1
  local status=fail
  local priority=10
  local TIMEFORMAT="%R %U %S"
  if [[ " $SUITE_CRITICAL " == *" $name "* ]]; then
    priority=0
  fi
  {
    time nice -n "$priority" make -s "test-$name" JOBS="$TEST_JOBS" TOP_JOBS="$SUITE_TOP_JOBS" \
      >"build/results/$name.log" 2>&1 && status=pass
  } 2>"build/results/$name.time"
  echo "$status" >"build/results/$name.status"
}
export -f run_one

if [ "$#" -eq 0 ]; then
  echo "run_suite: no tests registered" >&2
  echo "0 passed, 1 failed"
  exit 1
fi

start=$(date +%s)
printf '%s\n' "$@" | xargs -P "$SUITE_JOBS" -I{} bash -c 'run_one {}'
wall=$(($(date +%s) - start))

known=dv/tests/known_failures.txt
passed=0
failed=0
unexpected=0
cpu_total=0
for name in "$@"; do
  status=$(cat "$results/$name.status" 2>/dev/null || echo fail)
  read -r t_wall t_user t_sys < <(tail -n 1 "$results/$name.time" 2>/dev/null || echo "0 0 0")
  t_cpu=$(awk -v u="${t_user:-0}" -v s="${t_sys:-0}" 'BEGIN { printf "%.1f", u + s }')
  cpu_total=$(awk -v a="$cpu_total" -v b="$t_cpu" 'BEGIN { printf "%.1f", a + b }')
  timing=$(printf '%7.1f s wall %7.1f s CPU' "${t_wall:-0}" "$t_cpu")
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    printf 'PASS  %-24s %s\n' "$name" "$timing"
    if [ -f "$known" ] && grep -q "^$name " "$known"; then
      echo "      (listed as a known failure but passed: remove it from $known)"
    fi
  else
    failed=$((failed + 1))
    if [ -f "$known" ] && grep -q "^$name " "$known"; then
      printf 'FAIL  %-24s %s (known issue: %s)\n' "$name" "$timing" \
        "$(grep "^$name " "$known" | cut -d' ' -f2-)"
    else
      unexpected=$((unexpected + 1))
      printf 'FAIL  %-24s %s\n' "$name" "$timing"
      tail -n 30 "$results/$name.log" | sed 's/^/      /'
    fi
  fi
done
echo "run_suite: $# tests in ${wall} s wall, ${cpu_total} s CPU" \
  "(SUITE_JOBS=$SUITE_JOBS, TEST_JOBS=$TEST_JOBS)"
echo "$passed passed, $failed failed" | tee "$results/summary.txt"
if [ "$unexpected" -ne 0 ]; then
  echo "run_suite: $unexpected failure(s) not in the known-issues list" >&2
  exit 1
fi
