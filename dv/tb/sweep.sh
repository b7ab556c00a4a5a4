#!/usr/bin/env bash
# Seed sweep of one top-level test
#
# Runs TEST on COUNT seeds from FIRST, JOBS at a time, each through run_top.sh, and prints every
# seed's verdict and measured targets, then how many seeds passed and failed.
set -u
: "${TB_BIN:?}" "${TB_LIST:?}" "${TESTS_OUT:?}" "${TB_LOGS:?}"
test=${1:?test name}
first=${2:?first seed}
count=${3:?seed count}
jobs=${4:-3}
runner=$(dirname "$0")/run_top.sh
mkdir -p "$TB_LOGS"

# Run the seeds
echo "sweep $test: seeds $first to $((first + count - 1)), $jobs at a time"
seq "$first" $((first + count - 1)) | xargs -P "$jobs" -I{} bash -c \
  '"$0" "$1.s$2" > "$3/$1.s$2.out" 2>&1; echo "sweep $1.s$2: $(grep -E "^top $1.s$2: (passed|failed)" "$3/$1.s$2.out" | sed "s/^top [^ ]*: //")"' \
  "$runner" "$test" {} "$TB_LOGS"

# Gather the verdicts and figures
passed=0
failed=0
echo "sweep $test: measured targets"
for seed in $(seq "$first" $((first + count - 1))); do
  out="$TB_LOGS/$test.s$seed.out"
  if [ -f "$out" ] && grep -qE "^top $test.s$seed: passed" "$out"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "  $test.s$seed: failed or did not run"
  fi
  [ -f "$out" ] && sed -n "s/^  \($test.s$seed .*\)/  \1/p" "$out"
done
echo "sweep: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
