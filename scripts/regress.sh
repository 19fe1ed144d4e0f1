#!/usr/bin/env bash
# Runs top-level tests over a range of seeds and counts the seeds failed per test
set -euo pipefail

report=${REGRESS_DIR:-build/regress}
seeds=${REGRESS_SEEDS:-25}
first=${REGRESS_FIRST_SEED:-1001}
suite=dv/tests/tests.list
list=$report/tests.list
runs=$report/runs
last=$((first + seeds - 1))

rm -rf "$report"
mkdir -p "$runs"
: > "$list"

# Each test takes the plusargs of its lines in the suite. A test outside the suite, or one
# whose lines differ in their plusargs, cannot be run here and fails.
listed=()
for test in "$@"; do
  plusargs=$(awk -v test="$test" '$1 == test {
      line = ""
      for (i = 3; i <= NF; i++) line = line " " $i
      print line
    }' "$suite" | sort -u)
  if ! awk -v test="$test" '$1 == test { found = 1 } END { exit !found }' "$suite"; then
    echo "RESULT $test FAIL not in $suite" > "$runs/$test.result"
  elif (($(wc -l <<< "$plusargs") > 1)); then
    echo "RESULT $test FAIL lines of $suite with different plusargs" > "$runs/$test.result"
  else
    for seed in $(seq "$first" "$last"); do echo "$test $seed$plusargs"; done >> "$list"
    listed+=("$test")
  fi
done

status=0
if ((${#listed[@]} == 0)); then
  cat "$runs"/*.result 2> /dev/null || echo "No test to run"
  status=1
else
  TEST_LIST=$list TEST_REPORT=$report bash scripts/run_tests.sh "${listed[@]}" || status=1
fi

# Seeds per test. A failing seed that a known issue excuses is marked, and run_tests.sh has
# left it out of its count.
summary=$report/seeds.txt
total_runs=0 total_failed=0 total_cpu=0
{
  echo "Seeds $first to $last, CPU seconds per run on average"
  printf '  %-28s %5s %6s %6s  %s\n' test runs failed CPU "failed seeds"
  for test in "$@"; do
    ran=0 failed=0 cpu=0 failures=
    for seed in $(seq "$first" "$last"); do
      result=$runs/$test:$seed.result
      [[ -f $result ]] || continue
      ran=$((ran + 1))
      if grep -qE "^RESULT $test FAIL (build error|wall-clock time-out|exit status|no RESULT)" \
        "$result"; then
        failed=$((failed + 1))
        failures="$failures $seed(unfinished)"
      elif grep -qx "$test:$seed $test" "$report/known.txt" 2> /dev/null; then
        failed=$((failed + 1))
        failures="$failures $seed(known issue)"
      elif ! grep -q "^RESULT $test PASS$" "$result"; then
        failed=$((failed + 1))
        failures="$failures $seed"
      fi
      if [[ -f $runs/$test:$seed.time ]]; then
        cpu=$((cpu + $(awk '{ print $3 }' "$runs/$test:$seed.time")))
      fi
    done
    note=
    if ((ran < seeds)); then note=" (ran $ran of $seeds seeds)"; fi
    printf '  %-28s %5d %6d %6d %s%s\n' "$test" "$ran" "$failed" $((ran ? cpu / ran : 0)) \
      "$failures" "$note"
    if ((ran < seeds)); then status=1; fi
    total_runs=$((total_runs + ran))
    total_failed=$((total_failed + failed))
    total_cpu=$((total_cpu + cpu))
  done
  echo "  $total_runs runs, $total_failed failed, $total_cpu CPU s in all"
} > "$summary"
cat "$summary"
exit $status
