[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 12
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -I . -U SYNTHESIS --top rfa_dedupe_formal rfa_ram_sp.v rfa_secded_enc.v rfa_secded_dec.v rfa_fifo.v rfa_dedupe_replay.v rfa_dedupe_room.v rfa_dedupe.v rfa_dedupe_formal.sv
prep -top rfa_dedupe_formal

[files]
../../rtl/rfa_defs.vh
../../rtl/rfa_widths.vh
../../rtl/rfa_ram_sp.v
../../rtl/rfa_secded_enc.v
../../rtl/rfa_secded_dec.v
../../rtl/rfa_fifo.v
../../rtl/rfa_dedupe_replay.v
../../rtl/rfa_dedupe_room.v
../../rtl/rfa_dedupe.v
rfa_dedupe_formal.sv
