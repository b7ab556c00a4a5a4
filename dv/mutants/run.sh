#!/usr/bin/env bash
# Mutant runner
#
# Applies each row of the mutant table to a copy of rtl/ and runs the row's unit
# test against the copy. A mutant is killed when the test fails. A mutant that
# does not build, or whose test only runs out of wall-clock time, is not killed.
# Only rows whose test is named on the command line are run.
set -u
: "${SIM_RUN:?}" "${SIM_FILES_OPT:?}" "${SIM_TOP_OPT:?}" "${SIM_SEED_OPT:?}" "${BUILD:=build}"
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.txt
root=$(pwd)
killed=0
equivalent=0
survived=0
mkdir -p "$BUILD/eqy"
waived=0
enabled=" $* "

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

while IFS=$'\t' read -r id file line class operator old new test; do
  [ "$id" = "id" ] && continue
  case "$enabled" in *" $test "*) ;; *) continue ;; esac
  work="$BUILD/mutants/$id"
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
    echo "mutant $id: not applied"
    survived=$((survived + 1))
    continue
  fi
  (cd "$work" && timeout 600 $SIM_RUN "$SIM_FILES_OPT" "dv/unit/$test/tb.f" "$SIM_TOP_OPT" "tb_$test" "$SIM_SEED_OPT" 1) > "$work.log" 2>&1
  status=$?
  if [ "$status" -ne 0 ] && grep -qE '[0-9]+ passed, [1-9][0-9]* failed' "$work.log"; then
    echo "mutant $id ($file:$line $operator): killed by unit test $test"
    killed=$((killed + 1))
  elif [ "$status" -ne 0 ] && grep -qiE 'assert|error' "$work.log" && ! grep -qiE 'syntax|elaboration|cannot find|unknown module' "$work.log"; then
    echo "mutant $id ($file:$line $operator): killed by an assertion or check in unit test $test"
    killed=$((killed + 1))
  elif [ -f "dv/mutants/equivalence/$id.eqy" ] && prove_equivalent "$id" "$work"; then
    echo "mutant $id ($file:$line $operator): survived, proved equivalent (dv/mutants/equivalence/$id.eqy)"
    equivalent=$((equivalent + 1))
  elif grep -q "^$id " "$waivers" 2>/dev/null; then
    echo "mutant $id ($file:$line $operator): survived, waived: $(grep "^$id " "$waivers" | cut -d' ' -f2-)"
    waived=$((waived + 1))
  else
    echo "mutant $id ($file:$line $operator): SURVIVED unit test $test (exit $status, log $work.log)"
    survived=$((survived + 1))
  fi
done < "$table"
echo "mutants: $killed killed, $equivalent proved equivalent, $waived waived, $survived survived"
echo "mutants: $((killed + equivalent + waived)) passed, $survived failed"
[ "$survived" -eq 0 ]
