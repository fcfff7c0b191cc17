# Instrument state with FEED_AW 2 and INSTR_AW 2, queue depths as shipped
# queues and rules are abc pdr proofs, order and every model_* task are 1-induction proofs,
# and queues_cover reaches full queues and a long wait within 20 cycles.
[tasks]
queues
rules
order
model_merge
model_read
model_rows
model_waiting
model_reading
model_sweep
model_host
queues_cover

[options]
queues: mode prove
rules: mode prove
order: mode prove
order: depth 1
model_merge: mode prove
model_merge: depth 1
model_read: mode prove
model_read: depth 1
model_rows: mode prove
model_rows: depth 1
model_waiting: mode prove
model_waiting: depth 1
model_reading: mode prove
model_reading: depth 1
model_sweep: mode prove
model_sweep: depth 1
model_host: mode prove
model_host: depth 1
queues_cover: mode cover
queues_cover: depth 20

[engines]
queues: abc pdr
rules: abc pdr
order: smtbmc bitwuzla
model_merge: smtbmc yices
model_read: smtbmc yices
model_rows: smtbmc yices
model_waiting: smtbmc bitwuzla
model_reading: smtbmc yices
model_sweep: smtbmc yices
model_host: smtbmc yices
queues_cover: smtbmc yices

[script]
queues: read_slang -D FORMAL -D FV_QUEUES -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
rules: read_slang -D FORMAL -D FV_QUEUES -D FV_RULES -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 -G TMPL_AW=2 --top amb_instr_state_fv_pair rtl/amb_instr_state.v rtl/amb_rule_engine.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
order: read_slang -D FORMAL -D FV_ORDER -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
model_merge: read_slang -D FORMAL -D FV_MODEL -D FV_GROUP=19'h00003 -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
model_read: read_slang -D FORMAL -D FV_MODEL -D FV_GROUP=19'h0007C -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
model_rows: read_slang -D FORMAL -D FV_MODEL -D FV_GROUP=19'h00380 -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
model_waiting: read_slang -D FORMAL -D FV_MODEL -D FV_GROUP=19'h00400 -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
model_reading: read_slang -D FORMAL -D FV_MODEL -D FV_GROUP=19'h00800 -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
model_sweep: read_slang -D FORMAL -D FV_MODEL -D FV_GROUP=19'h03000 -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
model_host: read_slang -D FORMAL -D FV_MODEL -D FV_GROUP=19'h7C000 -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
queues_cover: read_slang -D FORMAL -D FV_QUEUES -D FV_COVER -I rtl/include -G FEED_AW=2 -G INSTR_AW=2 --top amb_instr_state rtl/amb_instr_state.v rtl/common/amb_ram_sp.v dv/formal/amb_instr_state_fv.sv
rules: prep -top amb_instr_state_fv_pair
~rules: prep -top amb_instr_state
# The order and model lemmas read the RAM rows, so memories become flops
order: memory_map
model_merge: memory_map
model_read: memory_map
model_rows: memory_map
model_waiting: memory_map
model_reading: memory_map
model_sweep: memory_map
model_host: memory_map

[files]
rtl/amb_instr_state.v rtl/amb_instr_state.v
rtl/amb_rule_engine.v rtl/amb_rule_engine.v
rtl/common/amb_ram_sp.v rtl/common/amb_ram_sp.v
rtl/include/amb_defs.vh rtl/include/amb_defs.vh
rtl/include/amb_regmap.vh rtl/include/amb_regmap.vh
dv/formal/amb_instr_state_fv.sv dv/formal/amb_instr_state_fv.sv
