[tasks]
order2
order4

[options]
mode bmc
order2: depth 20
order4: depth 16
timeout 900

[engines]
abc bmc3

[script]
order2: read_slang -I . -U SYNTHESIS -G NUM_MB=2 -G RESEND_BOUND=9 --top rfa_coh_order_formal rfa_ram_1r1w.v rfa_secded_enc.v rfa_secded_dec.v rfa_parity_gen.v rfa_parity_chk.v rfa_credit_cnt.v rfa_fifo.v rfa_link_rx.v rfa_coh_snp.v rfa_coh_mb.v rfa_coh_wb.v rfa_coh_grant.v rfa_coh_rdo.v rfa_link_tx.v rfa_coh.v rfa_coh_order_formal.sv
order4: read_slang -I . -U SYNTHESIS -G NUM_MB=4 -G RESEND_BOUND=9 --top rfa_coh_order_formal rfa_ram_1r1w.v rfa_secded_enc.v rfa_secded_dec.v rfa_parity_gen.v rfa_parity_chk.v rfa_credit_cnt.v rfa_fifo.v rfa_link_rx.v rfa_coh_snp.v rfa_coh_mb.v rfa_coh_wb.v rfa_coh_grant.v rfa_coh_rdo.v rfa_link_tx.v rfa_coh.v rfa_coh_order_formal.sv
prep -top rfa_coh_order_formal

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
rfa_coh_order_formal.sv
