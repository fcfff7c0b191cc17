# M10 against the unchanged parser, whole module at FEED_AW=1
[options]
mode prove

[engines]
# Merge the register pairs that match by induction first. Plain pdr did not
# close on the full miter in ten minutes.
abc scorr; pdr

[script]
read_slang --top amb_hdr_parser -G FEED_AW=1 gold.v
rename amb_hdr_parser gold
read_slang --top amb_hdr_parser -G FEED_AW=1 gate.v
rename amb_hdr_parser gate
# Both copies start from the same state. Registers without a reset would
# otherwise start apart and fail the miter on their first output.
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
amb_regmap.vh
