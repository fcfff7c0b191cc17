# M85 against the unchanged receive parser, whole module
[options]
mode prove

[engines]
# Merge the matching register pairs by induction first. Plain pdr did not
# close on the full miter in ten minutes.
abc scorr; pdr

[script]
read_slang --top amb_oe_parser gold.v
rename amb_oe_parser gold
read_slang --top amb_oe_parser gate.v
rename amb_oe_parser gate
# Both copies start from the same state. The header field registers have no
# reset and would otherwise start apart and fail the miter on their outputs.
setundef -zero -init gold gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
# The AIG flow maps adders with x on unused bits, which abc cannot take
techmap
opt -fast
setundef -zero

[files]
gold.v
gate.v
amb_defs.vh
amb_oe_defs.vh
