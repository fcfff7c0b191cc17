# Table command engine with FEED_AW 2, INSTR_AW 3 and TMPL_AW 2
# prove is an abc pdr proof, and cover reaches the command bound and both command kinds
# within 12 cycles.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -I rtl/include -G FEED_AW=2 -G INSTR_AW=3 -G TMPL_AW=2 --top amb_table_access rtl/amb_table_access.v dv/formal/amb_table_access_fv.sv
cover: read_slang -D FORMAL -D FV_COVER -I rtl/include -G FEED_AW=2 -G INSTR_AW=3 -G TMPL_AW=2 --top amb_table_access rtl/amb_table_access.v dv/formal/amb_table_access_fv.sv
prep -top amb_table_access
# The staging word write leaves x bits outside the word, which become free values
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl/amb_table_access.v rtl/amb_table_access.v
rtl/include/amb_defs.vh rtl/include/amb_defs.vh
rtl/include/amb_regmap.vh rtl/include/amb_regmap.vh
dv/formal/amb_table_access_fv.sv dv/formal/amb_table_access_fv.sv
