# Risk gate delay line at DELAY 2, 3 and 14
# The delay tasks are 1-induction proofs, and cover reaches a split poisoned FCS, a late
# frame, a passed frame, an abort and 16 frames owed an action within 20 cycles at DELAY 3.
[tasks]
delay2
delay3
delay14
cover

[options]
delay2: mode prove
delay2: depth 1
delay3: mode prove
delay3: depth 1
delay14: mode prove
delay14: depth 1
cover: mode cover
cover: depth 20

[engines]
delay2: smtbmc bitwuzla
delay3: smtbmc bitwuzla
delay14: smtbmc bitwuzla
cover: smtbmc yices

[script]
delay2: read_slang -D FORMAL -I rtl/include -G DELAY=2 --top amb_rg_delay rtl/amb_rg_delay.v dv/formal/amb_rg_delay_fv.sv
delay3: read_slang -D FORMAL -I rtl/include -G DELAY=3 --top amb_rg_delay rtl/amb_rg_delay.v dv/formal/amb_rg_delay_fv.sv
delay14: read_slang -D FORMAL -I rtl/include -G DELAY=14 --top amb_rg_delay rtl/amb_rg_delay.v dv/formal/amb_rg_delay_fv.sv
cover: read_slang -D FORMAL -D FV_COVER -I rtl/include -G DELAY=3 --top amb_rg_delay rtl/amb_rg_delay.v dv/formal/amb_rg_delay_fv.sv
prep -top amb_rg_delay

[files]
rtl/amb_rg_delay.v rtl/amb_rg_delay.v
rtl/include/amb_defs.vh rtl/include/amb_defs.vh
rtl/include/amb_rg_defs.vh rtl/include/amb_rg_defs.vh
dv/formal/amb_rg_delay_fv.sv dv/formal/amb_rg_delay_fv.sv
