`verilator_config

// Every module includes the shared localparams and uses only a few of them. Matched by
// message because a -file waiver covers only the first inclusion of a header.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'RFA_*"

// The top holds its ports only until the units are connected inside it.
lint_off -rule UNUSEDPARAM -file "*/rfa_top.v"
lint_off -rule UNUSEDSIGNAL -file "*/rfa_top.v"
lint_off -rule UNDRIVEN -file "*/rfa_top.v"
