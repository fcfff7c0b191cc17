`verilator_config
// Each include file carries the whole set of AMB_ localparams, and a module uses only some.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'AMB_*'"
