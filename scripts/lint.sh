#!/bin/sh
# Verilator -Wall and slang over one shipped file list, as simulated and with the RAMs
# mapped to macros as synthesized. Waivers live in scripts/lint_waivers.vlt.
set -eu
list="$1"
srcs=$(sed -e 's://.*::' "$list" | grep -v '^ *$' | tr '\n' ' ')
top=$(basename "$list" .f)
macros=$(ls rtl/common/fakeram/*.v)

verilator --lint-only -Wall -Irtl/include --top-module "$top" scripts/lint_waivers.vlt $srcs
slang --top "$top" -I rtl/include $srcs
echo "lint: $top clean"

verilator --lint-only -Wall -Irtl/include -DAMB_RAM_MACROS --top-module "$top" \
  scripts/lint_waivers.vlt $macros $srcs
slang --top "$top" -I rtl/include -D AMB_RAM_MACROS $macros $srcs
echo "lint: $top with RAM macros clean"
