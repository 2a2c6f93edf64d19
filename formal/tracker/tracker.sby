[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 14
timeout 900

[engines]
smtbmc yices

[script]
read_slang -I . -U SYNTHESIS --top rfa_tracker_formal rfa_ram_1r1w.v rfa_secded_enc.v rfa_secded_dec.v rfa_tracker_age.v rfa_tracker_opnd.v rfa_tracker_lookup.v rfa_tracker_ask.v rfa_tracker_end.v rfa_tracker_chain.v rfa_tracker_pick.v rfa_tracker.v rfa_tracker_formal.sv
cutpoint t:$memrd_v2
prep -top rfa_tracker_formal
cutpoint w:u_dut.u_pick.issue_request
opt_clean

[files]
../../rtl/rfa_defs.vh
../../rtl/rfa_widths.vh
../../rtl/rfa_ram_1r1w.v
../../rtl/rfa_secded_enc.v
../../rtl/rfa_secded_dec.v
../../rtl/rfa_tracker_age.v
../../rtl/rfa_tracker_opnd.v
../../rtl/rfa_tracker_lookup.v
../../rtl/rfa_tracker_ask.v
../../rtl/rfa_tracker_end.v
../../rtl/rfa_tracker_chain.v
../../rtl/rfa_tracker_pick.v
../../rtl/rfa_tracker.v
rfa_tracker_formal.sv
