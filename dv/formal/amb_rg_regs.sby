# Risk gate registers: table command bound and reject log
# command, command_short and log are 1-induction proofs and overflow is an abc pdr proof.
# command_short and command_cover bound the table ports at 6 cycles, so that the mutants and
# the cover reach the longest wait, and log_cover reaches a full log with a pop in the same
# cycle within 36 cycles.
[tasks]
command
command_short
log
overflow
command_cover
log_cover

[options]
command: mode prove
command: depth 1
command_short: mode prove
command_short: depth 1
log: mode prove
log: depth 1
overflow: mode prove
command_cover: mode cover
command_cover: depth 12
log_cover: mode cover
log_cover: depth 36

[engines]
command: smtbmc bitwuzla
command_short: smtbmc bitwuzla
log: smtbmc bitwuzla
overflow: abc pdr
command_cover: smtbmc yices
log_cover: smtbmc yices

[script]
command: read_slang -D FORMAL -D FV_COMMAND -I rtl/include --top amb_rg_regs rtl/amb_rg_regs.v dv/formal/amb_rg_regs_fv.sv
command_short: read_slang -D FORMAL -D FV_COMMAND -D FV_ACK_MAX=6 -I rtl/include --top amb_rg_regs rtl/amb_rg_regs.v dv/formal/amb_rg_regs_fv.sv
log: read_slang -D FORMAL -I rtl/include --top amb_rg_regs rtl/amb_rg_regs.v dv/formal/amb_rg_regs_fv.sv
overflow: read_slang -D FORMAL -D FV_OVERFLOW -I rtl/include --top amb_rg_regs rtl/amb_rg_regs.v dv/formal/amb_rg_regs_fv.sv
command_cover: read_slang -D FORMAL -D FV_COMMAND -D FV_COVER -D FV_ACK_MAX=6 -I rtl/include --top amb_rg_regs rtl/amb_rg_regs.v dv/formal/amb_rg_regs_fv.sv
log_cover: read_slang -D FORMAL -D FV_COVER -I rtl/include --top amb_rg_regs rtl/amb_rg_regs.v dv/formal/amb_rg_regs_fv.sv
prep -top amb_rg_regs
# The log harness leaves its pick input undriven, so that it is free in every cycle
setundef -undriven -anyseq
# The pdr task needs no log memory, so its read data is cut to free values, and abc takes
# no x bits, so those of the shift by a word index become free values too. Both only widen
# the behaviour.
overflow: flatten
overflow: cutpoint t:$mem_v2
overflow: techmap t:$shiftx
overflow: setundef -anyseq

[files]
rtl/amb_rg_regs.v rtl/amb_rg_regs.v
rtl/include/amb_defs.vh rtl/include/amb_defs.vh
rtl/include/amb_regmap.vh rtl/include/amb_regmap.vh
rtl/include/amb_rg_defs.vh rtl/include/amb_rg_defs.vh
rtl/include/amb_rg_regmap.vh rtl/include/amb_rg_regmap.vh
dv/formal/amb_rg_regs_fv.sv dv/formal/amb_rg_regs_fv.sv
