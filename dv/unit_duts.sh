# Modules under test of a unit testbench

# Look up a unit's modules in UNIT_DUTS, else mnu_UNIT
duts_of() {
  local item
  for item in $UNIT_DUTS; do
    if [ "${item%%=*}" = "$1" ]; then
      echo "${item#*=}" | tr ',' ' '
      return
    fi
  done
  echo "mnu_$1"
}
