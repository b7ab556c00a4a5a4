#!/usr/bin/env bash
# Coverage runs and report
#
# Runs the unit testbenches and top-level tests built with coverage, in parallel,
# each into its own data file, then merges the data and reports line and branch
# coverage of the RTL and the hit count of every cover point of the test plan. A
# run that fails its checks keeps its data but counts as failed unless
# doc/known_issues.rst lists it and it ended with its closing count. A crash, a
# time-out or an exit in error with no failed check fails also when listed, and
# so does a run that leaves no data or a cover point never reached, unless the
# same list names the point as cover:NAME.
set -u
: "${COV_OUT:?}" "${COV_TB_BIN:?}" "${TB_LIST:?}" "${TESTS_OUT:?}" "${COV_EXCLUSIONS:?}"
: "${COV_JOBS:=4}" "${COV_MIN:=90}" "${COV_UNITS:=}" "${COV_TESTS:=}" "${SEED:=1}" "${COV_POINTS:=}"
known_list=${KNOWN_LIST:-doc/known_issues.rst}
unit_limit=${COV_UNIT_LIMIT:-600}
top_limit=${COV_TOP_LIMIT:-300}
results=$COV_OUT/results
rm -rf "$results" "$COV_OUT/top" "$COV_OUT/annotated"
mkdir -p "$results" "$COV_OUT/top"

read -r -a units <<< "$COV_UNITS"
read -r -a points <<< "$COV_POINTS"
if [ -n "$COV_TESTS" ]; then
  read -r -a tests <<< "$COV_TESTS"
else
  mapfile -t tests < <(sed -e 's/#.*//' "$TB_LIST" | awk 'NF { print $1 }')
fi

# Judge one run by its exit code, closing count and data file
judge() {
  local kind=$1 name=$2 log=$3 data=$4 status=$5 secs=$6
  local counts failed verdict=pass broken=0 note
  counts=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$log" 2>/dev/null | tail -n 1)
  failed=$(grep -oE '[0-9]+ failed' <<< "$counts" | grep -oE '[0-9]+')
  note=${counts:-no closing count}
  if [ "$status" -eq 124 ]; then
    verdict=fail
    broken=1
    note="timed out"
  elif [ -z "$counts" ]; then
    verdict=fail
    broken=1
  elif [ "$failed" -eq 0 ] && [ "$status" -ne 0 ]; then
    verdict=fail
    broken=1
    note="$counts, no failed check"
  elif [ "$failed" -ne 0 ]; then
    verdict=fail
  fi
  if [ ! -s "$data" ]; then
    echo "fail" > "$results/$kind-$name"
    echo "coverage: $kind $name: $note (exit $status), no coverage data in ${secs}s, failed"
    return
  fi

  # Excuse a listed run only for failed checks
  if [ "$verdict" = fail ] && [ "$broken" -eq 0 ] && grep -q "\`\`$kind:$name\`\`" "$known_list" 2>/dev/null; then
    verdict=known
  fi
  echo "$verdict" > "$results/$kind-$name"
  case $verdict in
    pass) echo "coverage: $kind $name: $note in ${secs}s" ;;
    known) echo "coverage: $kind $name: $note (exit $status) in ${secs}s, known issue, data kept" ;;
    fail) echo "coverage: $kind $name: $note (exit $status) in ${secs}s, failed, see $log" ;;
  esac
}

run_unit() {
  local unit=$1 dir=$COV_OUT/unit/$1
  local bin=$dir/obj/Vtb_$1 data=$dir/coverage.dat log=$dir/run.log start status
  rm -f "$data" "$log"
  if [ ! -x "$bin" ]; then
    echo "fail" > "$results/unit-$unit"
    echo "coverage: unit $unit: not built, see $dir/build.log, failed"
    return
  fi
  start=$(date +%s)
  timeout "$unit_limit" "$bin" "+verilator+seed+$SEED" "+verilator+coverage+file+$data" > "$log" 2>&1
  status=$?
  judge unit "$unit" "$log" "$data" "$status" $(( $(date +%s) - start ))
}

run_top() {
  local test=$1 data=$COV_OUT/top/$1.dat log=$COV_OUT/top/$1.log start status
  if [ ! -x "$COV_TB_BIN" ]; then
    echo "fail" > "$results/top-$test"
    echo "coverage: top $test: harness not built, failed"
    return
  fi
  start=$(date +%s)
  MNU_COVERAGE_FILE=$data timeout "$top_limit" "$COV_TB_BIN" --list "$TB_LIST" --test "$test" \
    --programs "$TESTS_OUT" > "$log" 2>&1
  status=$?
  judge top "$test" "$log" "$data" "$status" $(( $(date +%s) - start ))
}

# Run everything, at most COV_JOBS at a time
echo "coverage: running ${#units[@]} unit testbenches and ${#tests[@]} top-level tests"
for unit in "${units[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$COV_JOBS" ]; do wait -n; done
  run_unit "$unit" &
done
for test in "${tests[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$COV_JOBS" ]; do wait -n; done
  run_top "$test" &
done
wait

runs_passed=0
runs_failed=0
unit_data=()
top_data=()
for unit in "${units[@]}"; do
  [ -s "$COV_OUT/unit/$unit/coverage.dat" ] && unit_data+=("$COV_OUT/unit/$unit/coverage.dat")
done
for test in "${tests[@]}"; do
  [ -s "$COV_OUT/top/$test.dat" ] && top_data+=("$COV_OUT/top/$test.dat")
done
# Count one verdict per run of the lists, and fail a run that left none
expected=()
for unit in "${units[@]}"; do expected+=("unit-$unit"); done
for test in "${tests[@]}"; do expected+=("top-$test"); done
for name in "${expected[@]}"; do
  verdict=$(cat "$results/$name" 2>/dev/null)
  if [ -z "$verdict" ]; then
    echo "coverage: ${name/-/ }: left no verdict, failed"
    runs_failed=$((runs_failed + 1))
  elif [ "$verdict" = fail ]; then
    runs_failed=$((runs_failed + 1))
  else
    runs_passed=$((runs_passed + 1))
  fi
done
echo "coverage: runs: $runs_passed with data, $runs_failed failed"

# Merge the data of the unit runs, of the top-level runs and of both
# A group without data was either not asked for or has its runs counted as failed.
merge() {
  local out=$1
  shift
  rm -f "$out" "$out.log"
  [ "$#" -eq 0 ] && return 0
  verilator_coverage --write "$out" "$@" > "$out.log" 2>&1 || { cat "$out.log"; rm -f "$out"; return 1; }
}
merge_failed=0
merge "$COV_OUT/unit.dat" "${unit_data[@]}" || merge_failed=$((merge_failed + 1))
merge "$COV_OUT/top.dat" "${top_data[@]}" || merge_failed=$((merge_failed + 1))
merge "$COV_OUT/merged.dat" "${unit_data[@]}" "${top_data[@]}" || merge_failed=$((merge_failed + 1))
if [ ! -s "$COV_OUT/merged.dat" ]; then
  echo "coverage: nothing to report"
  echo "coverage: $runs_passed passed, $((runs_failed + merge_failed + 1)) failed"
  exit 1
fi
echo "coverage: merged ${#unit_data[@]} unit and ${#top_data[@]} top-level data files"

# Figures per file, then the annotated sources
parts=()
[ -s "$COV_OUT/unit.dat" ] && parts+=(--part "unit=$COV_OUT/unit.dat")
[ -s "$COV_OUT/top.dat" ] && parts+=(--part "top=$COV_OUT/top.dat")
rm -f "$COV_OUT/counts"
python3 dv/coverage/report.py --merged "$COV_OUT/merged.dat" "${parts[@]}" \
  --lists rtl/mnu.f dv/unit/*/tb.f --exclusions "$COV_EXCLUSIONS" --minimum "$COV_MIN" \
  --rtl-data "$COV_OUT/rtl.dat" --report "$COV_OUT/report.txt" --counts "$COV_OUT/counts" \
  --points "${points[@]}" --known "$known_list"
if [ "$?" -ne 0 ] || ! read -r checks_passed checks_failed < "$COV_OUT/counts"; then
  echo "coverage: report failed"
  checks_passed=0
  checks_failed=1
fi

annotate_failed=0
if verilator_coverage --annotate "$COV_OUT/annotated" --annotate-all --annotate-min 1 "$COV_OUT/rtl.dat" \
  > "$COV_OUT/annotate.log" 2>&1; then
  echo "coverage: annotated sources in $COV_OUT/annotated, never reached lines start with %000000"
else
  annotate_failed=1
  echo "coverage: annotation failed, see $COV_OUT/annotate.log"
fi

passed=$((runs_passed + checks_passed))
failed=$((runs_failed + merge_failed + checks_failed + annotate_failed))
echo "coverage: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
