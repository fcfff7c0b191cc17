# Risk gate state unit with 4 instruments and a pending table of 4 entries
# Every proof task is unbounded: drain is abc pdr, the others k-induction. The cover tasks
# reach a full table, checks at each step of a commit, and two frames in the table.
[tasks]
lemmas
pending
drain
count
order
cover
pending_cover

[options]
lemmas: mode prove
lemmas: depth 2
pending: mode prove
pending: depth 14
drain: mode prove
count: mode prove
count: depth 2
order: mode prove
order: depth 2
cover: mode cover
cover: depth 30
pending_cover: mode cover
pending_cover: depth 40

[engines]
lemmas: smtbmc yices
pending: smtbmc yices
drain: abc pdr
count: smtbmc yices
order: smtbmc yices
cover: smtbmc yices
pending_cover: smtbmc yices

[script]
lemmas: read_slang -D FORMAL -D FV_LEMMAS -I rtl/include --top amb_rg_state rtl/amb_rg_state.v rtl/amb_rg_state_update.v rtl/common/amb_ram_sp.v dv/formal/amb_rg_state_fv.sv
pending: read_slang -D FORMAL -D FV_PENDING -I rtl/include --top amb_rg_state rtl/amb_rg_state.v rtl/amb_rg_state_update.v rtl/common/amb_ram_sp.v dv/formal/amb_rg_state_fv.sv
drain: read_slang -D FORMAL -D FV_DRAIN -I rtl/include --top amb_rg_state rtl/amb_rg_state.v rtl/amb_rg_state_update.v rtl/common/amb_ram_sp.v dv/formal/amb_rg_state_fv.sv
count: read_slang -D FORMAL -D FV_COUNT -I rtl/include --top amb_rg_state rtl/amb_rg_state.v rtl/amb_rg_state_update.v rtl/common/amb_ram_sp.v dv/formal/amb_rg_state_fv.sv
order: read_slang -D FORMAL -D FV_ORDER -I rtl/include --top amb_rg_state rtl/amb_rg_state.v rtl/amb_rg_state_update.v rtl/common/amb_ram_sp.v dv/formal/amb_rg_state_fv.sv
cover: read_slang -D FORMAL -D FV_DRAIN -D FV_COUNT -D FV_COVER -I rtl/include --top amb_rg_state rtl/amb_rg_state.v rtl/amb_rg_state_update.v rtl/common/amb_ram_sp.v dv/formal/amb_rg_state_fv.sv
pending_cover: read_slang -D FORMAL -D FV_PENDING -D FV_COVER -I rtl/include --top amb_rg_state rtl/amb_rg_state.v rtl/amb_rg_state_update.v rtl/common/amb_ram_sp.v dv/formal/amb_rg_state_fv.sv
# The row update is arithmetic that no property here looks at, so its result is free
cutpoint w:u_update.rs_new_row
prep -top amb_rg_state
memory_map
# Reads of the table at a slot number past its end are x, and become free values
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl/amb_rg_state.v rtl/amb_rg_state.v
rtl/amb_rg_state_update.v rtl/amb_rg_state_update.v
rtl/common/amb_ram_sp.v rtl/common/amb_ram_sp.v
rtl/include/amb_defs.vh rtl/include/amb_defs.vh
rtl/include/amb_rg_regmap.vh rtl/include/amb_rg_regmap.vh
dv/formal/amb_rg_state_fv.sv dv/formal/amb_rg_state_fv.sv

# The gate's sizes are localparams, so the proof reads its own copy of the size header with
# 4 instruments and 4 pending entries
--pycode-begin--
sizes = {"AMB_RG_INSTR_AW": 2, "AMB_RG_INSTRUMENTS": 4, "AMB_RG_PENDING_ENTRIES": 4}
output("[file rtl/include/amb_rg_defs.vh]")
found = set()
for line in open("rtl/include/amb_rg_defs.vh"):
    words = line.split()
    if len(words) > 2 and words[2] in sizes:
        line = f"localparam integer {words[2]} = {sizes[words[2]]};"
        found.add(words[2])
    output(line.rstrip("\n"))
assert found == set(sizes), "size header lacks " + ", ".join(sorted(set(sizes) - found))
--pycode-end--
