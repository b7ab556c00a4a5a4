#!/usr/bin/env bash
# Top-level test runner
#
# A failing test listed in doc/known_issues.rst as ``top:NAME`` is reported but
# does not fail the run.
set -u
: "${TB_BIN:?}" "${TB_LIST:?}" "${TESTS_OUT:?}" "${TB_LOGS:?}"
known_list=${KNOWN_LIST:-doc/known_issues.rst}
time_limit=${TB_TIME_LIMIT:-300}
mkdir -p "$TB_LOGS"

# Test names from the list, in order
mapfile -t tests < <(sed -e 's/#.*//' "$TB_LIST" | awk 'NF { print $1 }')
if [ "$#" -gt 0 ]; then
  tests=("$@")
fi

passed=0
failed=0
known=()
failing=()
targets=()
index=0
for test in "${tests[@]}"; do
  index=$((index + 1))
  log="$TB_LOGS/$test.log"
  echo "top $test: running ($index of ${#tests[@]})"
  start=$(date +%s)
  timeout "$time_limit" "$TB_BIN" --list "$TB_LIST" --test "$test" --programs "$TESTS_OUT" > "$log" 2>&1
  status=$?
  secs=$(( $(date +%s) - start ))
  counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  cycles=$(sed -n 's/^summary of .* after \([0-9]*\) cycles$/\1/p' "$log" | tail -n 1)

  # Judge by the exit code and the closing count together
  verdict=pass
  if [ "$status" -eq 124 ]; then
    verdict=fail
    counts="timed out after ${time_limit}s"
  elif [ -z "$counts" ]; then
    verdict=fail
    counts="no closing count (exit $status)"
  elif [ "$status" -ne 0 ] || ! grep -qE '^[0-9]+ passed, 0 failed$' <<< "$counts"; then
    verdict=fail
  fi

  # Figures this test measured
  while IFS= read -r line; do
    [ -n "$line" ] && targets+=("$test|$line")
  done < <(sed -n 's/^target: //p' "$log")
  sed -n 's/^target: /  /p' "$log"

  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
    echo "top $test: passed, $counts, ${cycles:-?} cycles in ${secs}s"
  elif grep -q "\`\`top:$test\`\`" "$known_list" 2>/dev/null; then
    known+=("$test")
    echo "top $test: failed, $counts, ${cycles:-?} cycles in ${secs}s (known issue, listed)"
    grep -m 3 -E '^ERROR' "$log" | sed 's/^/  /'
  else
    failed=$((failed + 1))
    failing+=("$test")
    echo "top $test: failed, $counts, ${cycles:-?} cycles in ${secs}s, see $log"
    grep -m 10 -E '^ERROR|%Error|%Warning|Assertion' "$log" | sed 's/^/  /'
  fi
done

# Every measured target, with the test that measured it
if [ ${#targets[@]} -ne 0 ]; then
  echo "measured targets:"
  for entry in "${targets[@]}"; do
    printf '  %-22s %s\n' "${entry%%|*}" "${entry#*|}"
  done
fi
[ ${#known[@]} -ne 0 ] && echo "known issues, not counted: ${known[*]}"
[ ${#failing[@]} -ne 0 ] && echo "failing tests: ${failing[*]}"
echo "top: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
