rtl/sva/rfa_ram_sp_sva.sv
rtl/sva/rfa_ram_1r1w_sva.sv
rtl/sva/rfa_secded_enc_sva.sv
rtl/sva/rfa_secded_dec_sva.sv
rtl/sva/rfa_parity_gen_sva.sv
rtl/sva/rfa_parity_chk_sva.sv
rtl/sva/rfa_credit_cnt_sva.sv
rtl/sva/rfa_fifo_sva.sv
