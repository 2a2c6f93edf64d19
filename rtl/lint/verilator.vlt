`verilator_config

// Every module includes the shared localparams and uses only a few of them. Matched by
// message because a -file waiver covers only the first inclusion of a header.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'RFA_*"

// Unit outputs of the contract that no other unit takes. rfa_coh reads the dirty flag
// from the read-out data rather than from the victim pick or the snoop match.
lint_off -rule UNUSEDSIGNAL -file "*/rfa_top.v" -match "Signal is not used: 'ca_vic_dirty'"
lint_off -rule UNUSEDSIGNAL -file "*/rfa_top.v" -match "Signal is not used: 'ca_snp_dirty'"
