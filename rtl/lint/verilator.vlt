`verilator_config

// Every module includes the shared localparams and uses only a few of them. Matched by
// message because a -file waiver covers only the first inclusion of a header.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'RFA_*"

// The tag-stage modules share the way record and update record names of one header and
// each uses only some of them.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'WS_*"
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'REC_*"
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'UPD_*"
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'UD_*"
