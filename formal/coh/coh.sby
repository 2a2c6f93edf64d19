[tasks]
bmc
bmc4

[options]
mode bmc
bmc: depth 46
bmc4: depth 70
# Both runs took close to 900 s on a loaded machine once the wrapper held the split
# grant queue, so the limit leaves room for a small CI machine. The 2-buffer run stops at
# depth 46, because each step past it doubled its time and depth 50 ran past 1,800 s in CI.
bmc: timeout 1800
bmc4: timeout 1800

[engines]
abc bmc3

[script]
bmc: read_slang -I . -U SYNTHESIS -G NUM_SNP_SLOT=2 -G NUM_MB=2 -G ANSWER_BOUND=33 --top rfa_coh_formal rfa_ram_1r1w.v rfa_secded_enc.v rfa_secded_dec.v rfa_parity_gen.v rfa_parity_chk.v rfa_credit_cnt.v rfa_fifo.v rfa_link_rx.v rfa_coh_snp.v rfa_coh_mb.v rfa_coh_wb.v rfa_coh_grant.v rfa_coh_rdo.v rfa_link_tx.v rfa_coh.v rfa_coh_formal.sv
bmc4: read_slang -I . -U SYNTHESIS -G NUM_SNP_SLOT=4 -G NUM_MB=1 -G ANSWER_BOUND=58 --top rfa_coh_formal rfa_ram_1r1w.v rfa_secded_enc.v rfa_secded_dec.v rfa_parity_gen.v rfa_parity_chk.v rfa_credit_cnt.v rfa_fifo.v rfa_link_rx.v rfa_coh_snp.v rfa_coh_mb.v rfa_coh_wb.v rfa_coh_grant.v rfa_coh_rdo.v rfa_link_tx.v rfa_coh.v rfa_coh_formal.sv
prep -top rfa_coh_formal

[files]
../../rtl/rfa_defs.vh
../../rtl/rfa_widths.vh
../../rtl/rfa_ram_1r1w.v
../../rtl/rfa_secded_enc.v
../../rtl/rfa_secded_dec.v
../../rtl/rfa_parity_gen.v
../../rtl/rfa_parity_chk.v
../../rtl/rfa_credit_cnt.v
../../rtl/rfa_fifo.v
../../rtl/rfa_link_rx.v
../../rtl/rfa_coh_snp.v
../../rtl/rfa_coh_mb.v
../../rtl/rfa_coh_wb.v
../../rtl/rfa_coh_grant.v
../../rtl/rfa_coh_rdo.v
../../rtl/rfa_link_tx.v
../../rtl/rfa_coh.v
rfa_coh_formal.sv
