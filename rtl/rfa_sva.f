rtl/sva/rfa_ram_sp_sva.sv
rtl/sva/rfa_ram_1r1w_sva.sv
rtl/sva/rfa_secded_enc_sva.sv
rtl/sva/rfa_secded_dec_sva.sv
rtl/sva/rfa_parity_gen_sva.sv
rtl/sva/rfa_parity_chk_sva.sv
rtl/sva/rfa_credit_cnt_sva.sv
rtl/sva/rfa_fifo_sva.sv
rtl/sva/rfa_link_tx_sva.sv
rtl/sva/rfa_link_rx_sva.sv
rtl/sva/rfa_ingress_sva.sv
rtl/sva/rfa_dedupe_sva.sv
rtl/sva/rfa_tracker_age_sva.sv
rtl/sva/rfa_tracker_sva.sv
rtl/sva/rfa_cache_sva.sv
rtl/sva/rfa_cache_pseudo_sva.sv
rtl/sva/rfa_alu_sva.sv
rtl/sva/rfa_coh_snp_sva.sv
rtl/sva/rfa_coh_rdo_sva.sv
rtl/sva/rfa_coh_mb_sva.sv
rtl/sva/rfa_coh_wb_sva.sv
rtl/sva/rfa_coh_sva.sv
rtl/sva/rfa_sync_sva.sv
rtl/sva/rfa_resp_sva.sv
rtl/sva/rfa_err_sva.sv
rtl/sva/rfa_regs_sva.sv
rtl/sva/rfa_fifo_formal_sva.sv
rtl/sva/rfa_credit_cnt_formal_sva.sv
rtl/sva/rfa_dedupe_formal_sva.sv
rtl/sva/rfa_tracker_formal_sva.sv
rtl/sva/rfa_cache_tags_formal_sva.sv
rtl/sva/rfa_cache_env_sva.sv
rtl/sva/rfa_way_wait_sva.sv
rtl/sva/rfa_coh_hold_sva.sv
rtl/sva/rfa_coh_formal_sva.sv
rtl/sva/rfa_bank_claim_sva.sv
rtl/sva/rfa_tracker_pin_sva.sv
rtl/sva/rfa_pseudo_wait_sva.sv
