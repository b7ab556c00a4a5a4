#!/usr/bin/env bash
# Proof runner
#
# Runs every task of every .sby file in this folder, at most FORMAL_JOBS at a
# time, and prints one total. A task passes only when SymbiYosys reports PASS:
# a failed, undecided, timed-out or broken task counts as failed.
set -u
cd "$(dirname "$0")/../.."
out=${FORMAL_OUT:-build/formal}
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-900}
mkdir -p "$out"

# List the tasks
list=()
for job in dv/formal/*.sby; do
  name=$(basename "$job" .sby)
  for task in $(sby --dumptasks "$job"); do
    list+=("$name $task")
  done
done
echo "formal: ${#list[@]} tasks, $jobs at a time, work folders in $out"

# Run one task and record its status
run_task() {
  local name=$1 task=$2 dir="$out/${1}_${2}" start secs status
  start=$(date +%s)
  echo "formal $name $task: running"
  rm -rf "$dir"
  timeout --kill-after=10 "$limit" sby -f -d "$dir" "dv/formal/$name.sby" "$task" > "$out/${name}_${task}.log" 2>&1
  secs=$(( $(date +%s) - start ))
  status=$(cat "$dir/status" 2>/dev/null | head -n 1)
  status=${status%% *}
  [ -n "$status" ] || status=ERROR
  echo "$status" > "$out/${name}_${task}.result"
  echo "formal $name $task: $status in ${secs}s"
  if [ "$status" != PASS ]; then
    grep -E 'failed assertion|unreached cover|counterexample trace|ERROR' \
      "$out/${name}_${task}.log" | head -n 5
  fi
}
export -f run_task
export out limit

rm -f "$out"/*.result
printf '%s\n' "${list[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1"'

# Count the results
pass=0
fail=0
for entry in "${list[@]}"; do
  set -- $entry
  if [ "$(cat "$out/${1}_${2}.result" 2>/dev/null)" = PASS ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
