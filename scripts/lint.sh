#!/bin/sh
# Verilator -Wall and slang over one shipped file list. Waivers live in scripts/lint_waivers.vlt.
set -eu
list="$1"
srcs=$(sed -e 's://.*::' "$list" | grep -v '^ *$')
top=$(basename "$list" .f)
verilator --lint-only -Wall -Irtl/include --top-module "$top" scripts/lint_waivers.vlt $srcs
slang --top "$top" -I rtl/include $srcs
echo "lint: $top clean"
