`verilator_config

// Every module includes the shared localparams and uses only a few of them. Matched by
// message because a -file waiver covers only the first inclusion of a header.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'RFA_*"

// Unit outputs of the contract that no other unit takes. The tracker applies its own
// chain-hit result, and the cache ignores the miss entry.
lint_off -rule UNUSEDSIGNAL -file "*/rfa_top.v" -match "Signal is not used: 'tr_lk_chain_hit'"
lint_off -rule UNUSEDSIGNAL -file "*/rfa_top.v" -match "Signal is not used: 'tr_miss_entry'"
