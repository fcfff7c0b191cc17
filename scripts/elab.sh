#!/bin/sh
# Yosys reads the whole design and fails on latches, loops, undriven or multiply driven nets,
# then checks each unit's combinational paths from input to output.
set -eu
list="$1"
srcs=$(sed -e 's://.*::' "$list" | grep -v '^ *$' | tr '\n' ' ')
top=$(basename "$list" .f)
mkdir -p build/elab
log=build/elab/$top.log
yosys -q -l "$log" -p "
  read_slang -I rtl/include --top $top $srcs
  hierarchy -check -top $top
  proc
  flatten
  opt_clean
  check -assert -noinit
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
" || { echo "elab: FAILED, see $log"; exit 1; }
echo "elab: $top clean"

# Each unit's combinational paths from input to output against its block's list
python3 scripts/unit_paths.py "$list" > "build/elab/paths_$top.log" 2>&1 || {
  cat "build/elab/paths_$top.log"
  exit 1
}
tail -n 1 "build/elab/paths_$top.log"
