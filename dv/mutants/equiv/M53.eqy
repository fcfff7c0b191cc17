# M53 against the unchanged state unit, whole module with each RAM as a black box
[gold]
read_slang -I rtl/include --keep-hierarchy --top amb_rg_state gold.v rtl/amb_rg_state_update.v rtl/common/amb_ram_sp.v
blackbox amb_ram_sp*
prep -flatten -top amb_rg_state

[gate]
read_slang -I rtl/include --keep-hierarchy --top amb_rg_state gate.v rtl/amb_rg_state_update.v rtl/common/amb_ram_sp.v
blackbox amb_ram_sp*
prep -flatten -top amb_rg_state

[strategy sat]
use sat
depth 5
