# Register block bank swap rules
# prove is an abc pdr proof, and cover reaches each cause that holds a swap within 8 cycles.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -I rtl/include --top amb_regs rtl/amb_regs.v dv/formal/amb_regs_fv.sv
cover: read_slang -D FORMAL -D FV_COVER -I rtl/include --top amb_regs rtl/amb_regs.v dv/formal/amb_regs_fv.sv
prep -top amb_regs

[files]
rtl/amb_regs.v rtl/amb_regs.v
rtl/include/amb_defs.vh rtl/include/amb_defs.vh
rtl/include/amb_regmap.vh rtl/include/amb_regmap.vh
dv/formal/amb_regs_fv.sv dv/formal/amb_regs_fv.sv
