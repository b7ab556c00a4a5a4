#!/usr/bin/env bash
# Mutant runner
#
# Applies each row of the mutant table to a copy of rtl/ and runs the row's unit
# test against the copy, MUTANT_JOBS rows at a time. A mutant is killed when the
# test fails: its closing count has a failed check, or the simulator reports a
# failed check or assertion. A mutant that does not build, or whose test runs
# out of wall-clock time, is not killed. Only rows whose test is named on the
# command line are run, and a run that names no row fails. Each row reports when
# it ends, and the totals follow the order of the table.
set -u
: "${SIM_RUN:?}" "${SIM_FILES_OPT:?}" "${SIM_TOP_OPT:?}" "${SIM_SEED_OPT:?}" "${SIM_CHECK_FAIL_RE:?}"
: "${SIM_RANDOM_STATE_OPT:?}" "${SIM_RANDOM_MODULE_OPT:?}"
: "${BUILD:=build}" "${MUTANT_TIME_LIMIT:=600}" "${SEED:=1}" "${UNIT_DUTS:=}"
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.txt
root=$(pwd)
mutant_jobs=${MUTANT_JOBS:-$(nproc)}
results=$BUILD/mutants/results
enabled=" $* "

. "$(dirname "${BASH_SOURCE[0]}")/../unit_duts.sh" || exit 1
. "$(dirname "${BASH_SOURCE[0]}")/../parallel.sh" || exit 1
require mutants flock timeout python3 "$table"
mkdir -p "$BUILD/eqy"
start_results "$results"
echo "mutants: unit tests on seed $SEED from a random start state, $mutant_jobs at a time"

# Prove a surviving mutant equivalent to the design
# The proof script names the mutant's copy as build/mutants/ID, so a copy of it
# with that path moved to the mutant's own copy under BUILD is proved instead.
prove_equivalent() {
  local id=$1 work=$2
  local script="$BUILD/eqy/$id.eqy"
  if ! grep -q "build/mutants/$id/" "dv/mutants/equivalence/$id.eqy"; then
    echo "mutant $id: dv/mutants/equivalence/$id.eqy does not read build/mutants/$id" > "$work.eqy.log"
    return 1
  fi
  sed "s|build/mutants/$id/|$work/|g" "dv/mutants/equivalence/$id.eqy" > "$script"
  eqy -f -j 4 -d "$BUILD/eqy/$id" "$script" > "$work.eqy.log" 2>&1 && grep -q "DONE (PASS" "$work.eqy.log"
}

# Keep a row's verdict under its place in the table, then report it
verdict() {
  keep_verdict "$1" "$2"
  say "$3"
}

# Apply one row, run its unit test and judge the mutant
run_mutant() {
  local index=$1 id file line class operator old new test
  IFS=$'\t' read -r id file line class operator old new test <<< "$2"
  local work="$BUILD/mutants/$id" status failed dut random_opts
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  ln -s "$root/dv" "$work/dv"
  if ! python3 - "$work/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
# the line may have moved since the draw: take the one line that still reads the same
if lines[number - 1].strip() != old:
    moved = [i + 1 for i, line in enumerate(lines) if line.strip() == old]
    if len(moved) != 1:
        sys.exit(f"line {number} of {path} is gone: {old}")
    number = moved[0]
text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
PY
  then
    verdict "$index" survived "mutant $id: not applied"
    return
  fi
  # Start the unit's modules from the seed's random state, as make test does
  random_opts=()
  for dut in $(duts_of "$test"); do
    random_opts+=("$SIM_RANDOM_MODULE_OPT" "$dut")
  done
  (cd "$work" && timeout "$MUTANT_TIME_LIMIT" $SIM_RUN "$SIM_FILES_OPT" "dv/unit/$test/tb.f" \
    "$SIM_TOP_OPT" "tb_$test" "$SIM_SEED_OPT" "$SEED" "$SIM_RANDOM_STATE_OPT$SEED" "${random_opts[@]}" \
    "+unit_seed=$SEED") > "$work.log" 2>&1
  status=$?

  # Count a wall-clock time-out as a survivor
  if [ "$status" -eq 124 ]; then
    verdict "$index" survived "mutant $id ($file:$line $operator): SURVIVED, unit test $test ran out of $MUTANT_TIME_LIMIT s of wall-clock time (log $work.log)"
    return
  fi

  # Read the closing count, then the simulator's failure reports
  failed=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$work.log" | tail -n 1 | grep -oE '[0-9]+ failed' | grep -oE '[0-9]+')
  if [ "$status" -ne 0 ] && [ "${failed:-0}" -gt 0 ]; then
    verdict "$index" killed "mutant $id ($file:$line $operator): killed by unit test $test"
  elif [ "$status" -ne 0 ] && grep -qE "$SIM_CHECK_FAIL_RE" "$work.log"; then
    verdict "$index" killed "mutant $id ($file:$line $operator): killed by an assertion or check in unit test $test ($(grep -m 1 -E "$SIM_CHECK_FAIL_RE" "$work.log"))"
  elif [ -f "dv/mutants/equivalence/$id.eqy" ] && prove_equivalent "$id" "$work"; then
    verdict "$index" equivalent "mutant $id ($file:$line $operator): survived, proved equivalent (dv/mutants/equivalence/$id.eqy)"
  elif grep -q "^$id " "$waivers" 2>/dev/null; then
    verdict "$index" waived "mutant $id ($file:$line $operator): survived, waived: $(grep "^$id " "$waivers" | cut -d' ' -f2-)"
  else
    verdict "$index" survived "mutant $id ($file:$line $operator): SURVIVED unit test $test (exit $status, log $work.log)"
  fi
}

# Pick the rows of the named unit tests in table order
ids=()
rows=()
while IFS= read -r row; do
  IFS=$'\t' read -r id file line class operator old new test <<< "$row"
  [ "$id" = "id" ] && continue
  case "$enabled" in *" $test "*) ;; *) continue ;; esac
  ids+=("$id")
  rows+=("$row")
done < "$table"
if [ ${#rows[@]} -eq 0 ]; then
  echo "mutants: $table has no rows for the unit tests named ($*)"
  exit 1
fi

# Run them, at most mutant_jobs at a time
run_listed "$mutant_jobs" : run_mutant "${rows[@]}"

# Count the verdicts in table order. A row that left none counts as a survivor.
killed=0
equivalent=0
waived=0
survived=0
surviving=()
for index in "${!ids[@]}"; do
  case $(verdict_of $((index + 1))) in
    killed) killed=$((killed + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    survived)
      survived=$((survived + 1))
      surviving+=("${ids[index]}")
      ;;
    *)
      echo "mutant ${ids[index]}: left no verdict, counted as a survivor"
      survived=$((survived + 1))
      surviving+=("${ids[index]}")
      ;;
  esac
done
[ ${#surviving[@]} -ne 0 ] && echo "mutants surviving: ${surviving[*]}"
echo "mutants: $killed killed, $equivalent proved equivalent, $waived waived, $survived survived"
echo "mutants: $((killed + equivalent + waived)) passed, $survived failed"
[ "$survived" -eq 0 ]
