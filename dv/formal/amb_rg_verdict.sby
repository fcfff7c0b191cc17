# Risk gate verdict unit at its shipped sizes
# prove is a 1-induction proof, and cover reaches every TCP class, a wrap of E through zero
# and a host command between two frames within 16 cycles.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -I rtl/include --top amb_rg_verdict rtl/common/amb_fifo.v rtl/amb_rg_verdict.v dv/formal/amb_rg_verdict_fv.sv
cover: read_slang -D FORMAL -D FV_COVER -I rtl/include --top amb_rg_verdict rtl/common/amb_fifo.v rtl/amb_rg_verdict.v dv/formal/amb_rg_verdict_fv.sv
prep -top amb_rg_verdict

[files]
rtl/common/amb_fifo.v rtl/common/amb_fifo.v
rtl/amb_rg_verdict.v rtl/amb_rg_verdict.v
rtl/include/amb_defs.vh rtl/include/amb_defs.vh
rtl/include/amb_regmap.vh rtl/include/amb_regmap.vh
rtl/include/amb_rg_defs.vh rtl/include/amb_rg_defs.vh
rtl/include/amb_rg_regmap.vh rtl/include/amb_rg_regmap.vh
dv/formal/amb_rg_verdict_fv.sv dv/formal/amb_rg_verdict_fv.sv
