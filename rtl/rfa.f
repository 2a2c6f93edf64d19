+incdir+rtl
rtl/rfa_ram_sp.v
rtl/rfa_ram_1r1w.v
rtl/rfa_secded_enc.v
rtl/rfa_secded_dec.v
rtl/rfa_parity_gen.v
rtl/rfa_parity_chk.v
rtl/rfa_credit_cnt.v
rtl/rfa_fifo.v
rtl/rfa_top.v
