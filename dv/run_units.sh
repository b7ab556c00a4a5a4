#!/usr/bin/env bash
# Unit test runner
#
# Runs each unit testbench named on the command line in the simulator, reads the
# closing count that every testbench prints, and prints one total. A unit whose
# testbench is listed in doc/known_issues.rst as ``unit:NAME`` is reported but
# does not fail the run when it fails checks. A listed unit that ends without
# its closing count, or exits in error with no failed check, still fails the
# run. UNIT_SEEDS (for example "align=1,2,3,4,5") gives units
# that run on several seeds at once instead of on SEED alone.
#
# Every unit's design under test starts from a random two-state value of its
# registers, drawn from the run's seed. The design is the module mnu_NAME, and
# UNIT_DUTS (for example "stream_pred=mnu_stream_pred,mnu_pred_train") names
# the modules of units that test more than one, or another unit's design.
set -u
: "${SIM_RUN:?}" "${SIM_FILES_OPT:?}" "${SIM_TOP_OPT:?}" "${SIM_SEED_OPT:?}"
: "${SIM_RANDOM_STATE_OPT:?}" "${SIM_RANDOM_MODULE_OPT:?}"
: "${SEED:=1}" "${BUILD:=build}" "${UNIT_SEEDS:=}" "${UNIT_DUTS:=}"
known_list=doc/known_issues.rst
mkdir -p "$BUILD/unit"
total_pass=0
total_fail=0
units_failed=()

. "$(dirname "${BASH_SOURCE[0]}")/unit_duts.sh" || exit 1

# Look up a unit's seeds in UNIT_SEEDS, else SEED
seeds_of() {
  listed_for "$UNIT_SEEDS" "$1" "$SEED"
}

for unit in "$@"; do
  seeds=$(seeds_of "$unit")
  duts=$(duts_of "$unit")
  echo "unit $unit: running (seed ${seeds// /, }, random start of ${duts// /, })"

  # Refuse a module that the testbench sources of the unit's file list, and the files they include,
  # never instantiate, whose start would stay unknown
  sources=$(grep -E '^dv/unit/' "dv/unit/$unit/tb.f")
  for name in $(grep -ho '`include "[^"]*"' $sources | cut -d'"' -f2); do
    for dir in $(sed -n 's/^+incdir+//p' "dv/unit/$unit/tb.f"); do
      [ -f "$dir/$name" ] && sources="$sources $dir/$name"
    done
  done
  random_opts=()
  missing=""
  for dut in $duts; do
    grep -qE "^[[:space:]]*$dut\b" $sources || missing="$missing $dut"
    random_opts+=("$SIM_RANDOM_MODULE_OPT" "$dut")
  done
  if [ -n "$missing" ]; then
    echo "unit $unit: the testbench instantiates no$missing: counted as failed"
    units_failed+=("$unit")
    total_fail=$((total_fail + 1))
    continue
  fi

  # Start every seed of the unit
  for seed in $seeds; do
    log="$BUILD/unit/$unit.log"
    [ "$seeds" != "$seed" ] && log="$BUILD/unit/$unit.s$seed.log"
    (
      start=$(date +%s)
      $SIM_RUN "$SIM_FILES_OPT" "dv/unit/$unit/tb.f" "$SIM_TOP_OPT" "tb_$unit" "$SIM_SEED_OPT" "$seed" \
        "$SIM_RANDOM_STATE_OPT$seed" "${random_opts[@]}" "+unit_seed=$seed" > "$log" 2>&1
      echo "$? $(( $(date +%s) - start ))" > "$log.status"
    ) &
  done
  wait

  # Read each seed's closing count
  for seed in $seeds; do
    name=$unit
    log="$BUILD/unit/$unit.log"
    if [ "$seeds" != "$seed" ]; then
      name="$unit seed $seed"
      log="$BUILD/unit/$unit.s$seed.log"
    fi
    read -r status secs < "$log.status"
    broken=0
    counts=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
    pass=$(grep -oE '[0-9]+ passed' <<< "$counts" | grep -oE '[0-9]+')
    fail=$(grep -oE '[0-9]+ failed' <<< "$counts" | grep -oE '[0-9]+')
    if [ -z "$counts" ]; then
      echo "unit $name: no closing count in $log (exit $status): counted as failed"
      pass=0
      fail=1
      broken=1
    elif [ "$status" -ne 0 ] && [ "$fail" -eq 0 ]; then
      echo "unit $name: exit $status with no failed check: counted as failed"
      fail=1
      broken=1
    fi
    if [ "$broken" -eq 0 ] && [ "$fail" -ne 0 ] && grep -q "\`\`unit:$unit\`\`" "$known_list" 2>/dev/null; then
      echo "unit $name: $pass passed, $fail failed in ${secs}s (known issue, listed)"
      total_pass=$((total_pass + pass))
      continue
    fi
    echo "unit $name: $pass passed, $fail failed in ${secs}s"
    [ "$fail" -ne 0 ] && { tail -n 20 "$log"; units_failed+=("$name"); }
    total_pass=$((total_pass + pass))
    total_fail=$((total_fail + fail))
  done
done
[ ${#units_failed[@]} -ne 0 ] && echo "failing units: ${units_failed[*]}"
echo "unit tests: $total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
