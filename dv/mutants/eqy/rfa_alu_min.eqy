# The runner fills in @GOLD@ and @GATE@ with the rtl folders of the unchanged
# tree and of the mutant's copy.

# s9_valid_reg starts at its reset value. Before the first reset edge the
# result register can load from random stage-9 state, so equivalence is
# claimed only for states reached after reset.
[gold]
read_slang --top rfa_alu -G ENABLE_FP=0 -G ENABLE_CAS128=0 -I @GOLD@ @GOLD@/rfa_alu.v @GOLD@/rfa_alu_fwd.v
prep -top rfa_alu
setattr -set init 1'b0 w:s9_valid_reg

[gate]
read_slang --top rfa_alu -G ENABLE_FP=0 -G ENABLE_CAS128=0 -I @GATE@ @GATE@/rfa_alu.v @GATE@/rfa_alu_fwd.v
prep -top rfa_alu
setattr -set init 1'b0 w:s9_valid_reg

# Left unmatched so that the stage-9 valid and opcode registers sit inside the
# partition of the result register, where induction sees that a CAS128 flag
# never reaches it in this build.
[match *]
gold-nomatch s9_valid_reg
gate-nomatch s9_valid_reg
gold-nomatch s9_cas128_reg
gate-nomatch s9_cas128_reg
gold-nomatch s9_int_done
gate-nomatch s9_int_done
gold-nomatch s9_slot_live
gate-nomatch s9_slot_live
gold-nomatch s9_old_row1
gate-nomatch s9_old_row1
gold-nomatch s9_value
gate-nomatch s9_value

[strategy simple]
use sat
depth 5

[strategy deep]
use sby
depth 5
engine smtbmc yices
xprop off
