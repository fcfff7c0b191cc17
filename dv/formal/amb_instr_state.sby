[tasks]
queues
rules
order
model
model_bmc3
model_bmc
queues_cover

[options]
queues: mode prove
rules: mode prove
order: mode prove
order: depth 1
model: mode prove
model: depth 1
model_bmc3: mode bmc
model_bmc3: depth 60
model_bmc: mode bmc
model_bmc: depth 60
queues_cover: mode cover
queues_cover: depth 40

[engines]
queues: abc pdr
rules: abc pdr
order: smtbmc bitwuzla
model: smtbmc yices
model_bmc3: abc bmc3
model_bmc: smtbmc yices
queues_cover: smtbmc yices

[script]
queues: read_slang -D FORMAL -D FV_QUEUES -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
order: read_slang -D FORMAL -D FV_ORDER -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
model: read_slang -D FORMAL -D FV_MODEL -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
model_bmc3: read_slang -D FORMAL -D FV_MODEL -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
model_bmc: read_slang -D FORMAL -D FV_MODEL -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
queues_cover: read_slang -D FORMAL -D FV_QUEUES -D FV_COVER -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
rules: read_slang -D FORMAL -D FV_QUEUES -D FV_RULES -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 -G TMPL_AW=2 --top amb_instr_state_fv_pair rtl/amb_instr_state.v rtl/amb_rule_engine.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
rules: prep -top amb_instr_state_fv_pair
~rules: prep -top amb_instr_state
order: memory_map
order: opt -fast
model: memory_map
model: opt -fast
model_bmc: memory_map

[files]
rtl/amb_instr_state.v rtl/amb_instr_state.v
rtl/amb_rule_engine.v rtl/amb_rule_engine.v
rtl/common/amb_ram_sp.v rtl/common/amb_ram_sp.v
rtl/include/amb_defs.vh rtl/include/amb_defs.vh
rtl/include/amb_regmap.vh rtl/include/amb_regmap.vh
dv/formal/amb_instr_state_fv.sv dv/formal/amb_instr_state_fv.sv
