+incdir+rtl/include
rtl/lib/gha_fifo.v
rtl/lib/gha_set_index.v
rtl/lib/gha_secded_enc.v
rtl/lib/gha_secded_dec.v
rtl/lib/gha_plru.v
rtl/lib/gha_age_matrix.v
rtl/lib/gha_rr_arbiter.v
rtl/lib/gha_ram_sp.v
rtl/lib/gha_ram_1r1w.v
rtl/core/gha_ingress.v
rtl/core/gha_sf_issue.v
rtl/core/gha_sf_lookup.v
rtl/core/gha_sf_victim.v
rtl/core/gha_sf_walk.v
rtl/core/gha_sf.v
rtl/core/gha_trk_alloc.v
rtl/core/gha_trk_chain.v
rtl/core/gha_trk_match.v
rtl/core/gha_trk_pick.v
rtl/core/gha_trk_queue.v
rtl/core/gha_trk_retire.v
rtl/core/gha_trk_atomic.v
rtl/core/gha_trk.v
rtl/core/gha_dec_table.v
rtl/core/gha_dec.v
rtl/core/gha_snp.v
rtl/core/gha_bie.v
rtl/core/gha_bie_walk.v
rtl/core/gha_dbuf_alu.v
rtl/core/gha_dbuf_exec.v
rtl/core/gha_dbuf.v
rtl/core/gha_axi.v
rtl/core/gha_egr.v
rtl/core/gha_evc.v
rtl/core/gha_dbg_probe.v
rtl/core/gha_dbg_trigger.v
rtl/core/gha_dbg_trace.v
rtl/core/gha_dbg_regs.v
rtl/core/gha_dbg_core.v
rtl/core/gha_dbg.v
rtl/core/gha_regs.v
rtl/core/gha_top.v
