#!/usr/bin/env bash
# Top-level test runner
#
# Each seed of a test runs as NAME.sSEED, TB_RUN_JOBS runs at a time, each
# with its own log. A failing run listed in doc/known_issues.rst as
# ``top:NAME.sSEED``, or as ``top:NAME`` for every seed, is reported but does
# not fail the run. A run listed as a missed target must fail on its target
# lines alone. Arguments name tests (every seed) or single runs (NAME.sSEED,
# any seed), and a list with no runs fails. Each run reports when it ends, and
# the summary follows the list.
set -u
: "${TB_BIN:?}" "${TB_LIST:?}" "${TESTS_OUT:?}" "${TB_LOGS:?}"
known_list=${KNOWN_LIST:-doc/known_issues.rst}
run_jobs=${TB_RUN_JOBS:-$(nproc)}

# A run listed for a missed target is excused only for target lines, so that
# any other error in it still fails the run
only_target_errors() {
  local target='^ERROR: cycle [0-9]+: target .* missed'
  grep -qE "$target" "$1" && ! grep -E '^ERROR|%Error|Assertion' "$1" | grep -qvE "$target"
}
time_limit=${TB_TIME_LIMIT:-300}
results=$TB_LOGS/results

. "$(dirname "${BASH_SOURCE[0]}")/../parallel.sh" || exit 1
require top flock timeout "$TB_LIST"
mkdir -p "$TB_LOGS"
start_results "$results"

# Runs of the list, in order: one per test and seed
mapfile -t listed < <(sed -e 's/#.*//' "$TB_LIST" | awk 'NF { print $1, $2 }')
runs=()
select_runs() {
  local want=$1 line name seed seeds
  for line in "${listed[@]}"; do
    name=${line%% *}
    if [ "$want" = "$name" ]; then
      IFS=, read -r -a seeds <<< "${line#* }"
      for seed in "${seeds[@]}"; do
        runs+=("$name.s$seed")
      done
      return
    elif [[ "$want" == "$name".s* ]]; then
      runs+=("$want")
      return
    fi
  done
  runs+=("$want")
}
if [ "$#" -gt 0 ]; then
  for want in "$@"; do
    select_runs "$want"
  done
else
  for line in "${listed[@]}"; do
    select_runs "${line%% *}"
  done
fi
if [ ${#runs[@]} -eq 0 ]; then
  echo "top: $TB_LIST lists no runs"
  exit 1
fi

# Run one test on one seed, judge it and keep its verdict under its place in the list
run_one() {
  local index=$1 run=$2
  local test=${run%.s*} seed=${run##*.s}
  local log="$TB_LOGS/$run.log" report="$results/$index.report"
  local start status secs counts cycles verdict listing
  start=$(date +%s)
  if [ "$test" = "$run" ] || ! [[ "$seed" =~ ^(0x)?[0-9a-fA-F]+$ ]]; then
    echo "ERROR: $run names no test of $TB_LIST with a seed (NAME.sSEED)" > "$log"
    status=2
  else
    timeout "$time_limit" "$TB_BIN" --list "$TB_LIST" --test "$test" --seed "$seed" --programs "$TESTS_OUT" \
      > "$log" 2>&1
    status=$?
  fi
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

  # Figures this test measured, then the result
  {
    sed -n 's/^target: /  /p' "$log"
    if [ "$verdict" = pass ]; then
      echo "top $run: passed, $counts, ${cycles:-?} cycles in ${secs}s"
    elif listing=$(grep -F -e "\`\`top:$run\`\`" -e "\`\`top:$test\`\`" "$known_list" 2>/dev/null) &&
         ! { grep -q "missed target" <<< "$listing" && ! only_target_errors "$log"; }; then
      verdict=known
      echo "top $run: failed, $counts, ${cycles:-?} cycles in ${secs}s (known issue, listed)"
      grep -m 3 -E '^ERROR' "$log" | sed 's/^/  /'
    else
      echo "top $run: failed, $counts, ${cycles:-?} cycles in ${secs}s, see $log"
      grep -m 10 -E '^ERROR|%Error|%Warning|Assertion' "$log" | sed 's/^/  /'
    fi
  } > "$report"
  keep_verdict "$index" "$verdict"
  say < "$report"
}

# Report a run as it starts
announce() {
  say "top $2: running ($1 of ${#runs[@]})"
}

# Start the runs in list order, at most run_jobs at a time
echo "top: ${#runs[@]} runs, $run_jobs at a time"
run_listed "$run_jobs" announce run_one "${runs[@]}"

# Count the verdicts in list order. A run that left none has crashed the runner's job and fails.
passed=0
failed=0
known=()
failing=()
targets=()
for index in "${!runs[@]}"; do
  run=${runs[index]}
  verdict=$(verdict_of $((index + 1)))
  case $verdict in
    pass) passed=$((passed + 1)) ;;
    known) known+=("$run") ;;
    *)
      [ "$verdict" = fail ] || echo "top $run: left no verdict, counted as failed"
      failed=$((failed + 1))
      failing+=("$run")
      ;;
  esac
  while IFS= read -r line; do
    [ -n "$line" ] && targets+=("$run|$line")
  done < <(sed -n 's/^target: //p' "$TB_LOGS/$run.log" 2>/dev/null)
done

# Every measured target, with the test that measured it
if [ ${#targets[@]} -ne 0 ]; then
  echo "measured targets:"
  for entry in "${targets[@]}"; do
    printf '  %-26s %s\n' "${entry%%|*}" "${entry#*|}"
  done
fi
[ ${#known[@]} -ne 0 ] && echo "known issues, not counted: ${known[*]}"
[ ${#failing[@]} -ne 0 ] && echo "failing tests: ${failing[*]}"
echo "top: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
