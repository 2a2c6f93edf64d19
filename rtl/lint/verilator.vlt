`verilator_config

// Every module includes the shared localparams and uses only a few of them. Matched by
// message because a -file waiver covers only the first inclusion of a header.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'RFA_*"

