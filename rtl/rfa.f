+incdir+rtl
rtl/rfa_ram_sp.v
rtl/rfa_ram_1r1w.v
rtl/rfa_secded_enc.v
rtl/rfa_secded_dec.v
rtl/rfa_parity_gen.v
rtl/rfa_parity_chk.v
rtl/rfa_credit_cnt.v
rtl/rfa_fifo.v
rtl/rfa_link_tx.v
rtl/rfa_link_rx.v
rtl/rfa_ingress.v
rtl/rfa_dedupe_replay.v
rtl/rfa_dedupe_room.v
rtl/rfa_dedupe.v
rtl/rfa_tracker_age.v
rtl/rfa_tracker_opnd.v
rtl/rfa_tracker_lookup.v
rtl/rfa_tracker_ask.v
rtl/rfa_tracker_end.v
rtl/rfa_tracker_chain.v
rtl/rfa_tracker_pick.v
rtl/rfa_tracker.v
rtl/rfa_cache_yield.v
rtl/rfa_cache_update.v
rtl/rfa_cache_lookup.v
rtl/rfa_cache_match.v
rtl/rfa_cache_victim.v
rtl/rfa_cache_tags.v
rtl/rfa_cache_issue.v
rtl/rfa_cache_correct.v
rtl/rfa_cache_pseudo.v
rtl/rfa_cache_stages.v
rtl/rfa_cache_port.v
rtl/rfa_cache_done.v
rtl/rfa_cache.v
rtl/rfa_alu_fadd.v
rtl/rfa_alu_fwd.v
rtl/rfa_alu.v
rtl/rfa_coh_snp.v
rtl/rfa_coh_mb.v
rtl/rfa_coh_wb.v
rtl/rfa_coh_grant.v
rtl/rfa_coh_rdo.v
rtl/rfa_coh.v
rtl/rfa_sync_mon.v
rtl/rfa_sync.v
rtl/rfa_resp.v
rtl/rfa_err.v
rtl/rfa_regs.v
rtl/rfa_top.v
