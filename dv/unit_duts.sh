# Modules under test of a unit testbench

# Look up NAME in a list of NAME=A,B items, else print the default
listed_for() {
  local list=$1 name=$2 default=$3 item
  for item in $list; do
    if [ "${item%%=*}" = "$name" ]; then
      echo "${item#*=}" | tr ',' ' '
      return
    fi
  done
  echo "$default"
}

# Look up a unit's modules in UNIT_DUTS, else mnu_UNIT
duts_of() {
  listed_for "$UNIT_DUTS" "$1" "mnu_$1"
}
