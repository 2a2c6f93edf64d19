# The runner fills in @GOLD@ and @GATE@ with the rtl folders of the unchanged
# tree and of the mutant's copy.

[gold]
read_slang --top rfa_alu -G ENABLE_FP=0 -G ENABLE_CAS128=0 -I @GOLD@ @GOLD@/rfa_alu.v @GOLD@/rfa_alu_fwd.v
prep -top rfa_alu

[gate]
read_slang --top rfa_alu -G ENABLE_FP=0 -G ENABLE_CAS128=0 -I @GATE@ @GATE@/rfa_alu.v @GATE@/rfa_alu_fwd.v
prep -top rfa_alu

# The net carries the mutated constant itself. Nothing reads it in this build,
# so it is left out of the match and only the outputs are compared.
[match *]
gold-nomatch s9_old_row1
gate-nomatch s9_old_row1

[strategy simple]
use sat
depth 5
