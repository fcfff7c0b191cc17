`verilator_config
// Each include file carries the whole set of localparams, and a module uses only some.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*"
