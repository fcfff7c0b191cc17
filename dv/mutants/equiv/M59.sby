# M59 against the unchanged risk gate parser, whole module
[options]
mode prove
depth 1

[engines]
# yices did not close the induction step in 10 minutes, bitwuzla takes under a minute
smtbmc bitwuzla

[script]
read_slang --top amb_rg_parser gold.v udp_lemma.sv
rename amb_rg_parser gold
read_slang --top amb_rg_parser gate.v udp_lemma.sv
rename amb_rg_parser gate

# Every register but the flag itself, and the lemma, become ports to compare
expose -dff -shared gold/w:* gate/w:* */w:rp_fr_udp %d
expose -shared gold/w:lemma.udp_known gate/w:lemma.udp_known
rename -hide gold/w:* gold/x:* %d
rename -hide gate/w:* gate/x:* %d

# Both copies start from the same state. Registers without a reset would
# otherwise start apart and fail on their first compare.
setundef -zero -init gold gate

# One assertion per port pair, so the induction step sees every register pair
# equal and the lemma holding in the cycle before
equiv_make -make_assert gold gate miter
hierarchy -top miter

[file udp_lemma.sv]
module rg_parser_udp_lemma (
    input wire [2:0] rp_state,
    input wire [4:0] rp_word,
    input wire [3:0] rp_ihl,
    input wire rp_fr_udp
);
  // The two flags may differ only outside a walk or before its protocol word (rp_word 2)
  // has loaded them. A walk with an IHL under 3 is unreachable, because a walk starts only
  // with an IHL of 5 or more, but there rp_word 1 or 2 would already be an L4 word, so the
  // lemma asks the flags to agree in it to stay inductive.
  (* keep *) wire udp_known = rp_fr_udp && (rp_state == 3'd3) &&
      ((rp_word >= 5'd3) || (rp_ihl < 4'd3));
endmodule

bind amb_rg_parser rg_parser_udp_lemma lemma (.*);

[files]
gold.v
gate.v
amb_defs.vh
amb_rg_defs.vh
amb_rg_regmap.vh
