# Parallel runs with verdicts in list order

# Check the tools and files that every run needs
require() {
  local label=$1 item missing=0
  shift
  for item in "$@"; do
    if [[ "$item" == */* ]]; then
      [ -r "$item" ] || { echo "$label: $item not found"; missing=1; }
    else
      command -v "$item" > /dev/null 2>&1 || { echo "$label: $item not found"; missing=1; }
    fi
  done
  [ "$missing" -eq 0 ] || exit 1
}

# Stop a process, then everything it started
# The children are listed first because they are handed to init once their parent is gone. Each
# child is signalled itself since timeout runs its command in a process group of its own.
stop_tree() {
  local children child
  children=$(ps -o pid= --ppid "$1" 2>/dev/null)
  kill "$1" 2>/dev/null
  for child in $children; do
    stop_tree "$child"
  done
}

# Empty the results folder and stop the runs in flight when the runner is stopped
start_results() {
  parallel_results=$1
  rm -rf "$parallel_results"
  mkdir -p "$parallel_results" || exit 1
  trap 'for job in $(jobs -p); do stop_tree "$job"; done; exit 130' INT TERM
}

# Print the arguments, or else the input, whole, so that the lines of runs ending together do not mix
say() {
  if [ "$#" -gt 0 ]; then
    printf '%s\n' "$*" | flock "$parallel_results/.lock" cat
  else
    flock "$parallel_results/.lock" cat
  fi
}

# Keep the verdict of the item at a place in the list
keep_verdict() {
  echo "$2" > "$parallel_results/$1"
}

# Read it back, empty when the item left none
verdict_of() {
  cat "$parallel_results/$1" 2>/dev/null
}

# Call RUN PLACE ITEM for every item in the background, at most JOBS at a time, and wait for
# them all. ANNOUNCE PLACE ITEM is called first in the foreground, so that its lines keep the
# list order.
run_listed() {
  local limit=$1 announce=$2 run=$3 place
  shift 3
  for ((place = 1; place <= $#; place++)); do
    while [ "$(jobs -rp | wc -l)" -ge "$limit" ]; do
      wait -n
    done
    "$announce" "$place" "${!place}"
    "$run" "$place" "${!place}" &
  done
  wait
}
