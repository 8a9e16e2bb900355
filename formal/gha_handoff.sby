[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 40
reach: mode cover
reach: depth 36
timeout 600

[engines]
smtbmc yices

[script]
prove: read_slang -I . --top gha_handoff_formal gha_handoff_formal.sv gha_fifo.v gha_set_index.v gha_secded_enc.v gha_secded_dec.v gha_plru.v gha_age_matrix.v gha_rr_arbiter.v gha_ram_sp.v gha_ram_1r1w.v gha_ingress.v gha_sf_issue.v gha_sf_lookup.v gha_sf_victim.v gha_sf_walk.v gha_sf.v gha_trk_alloc.v gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v gha_trk_retire.v gha_trk_atomic.v gha_trk.v gha_dec_table.v gha_dec.v gha_snp.v gha_bie.v gha_bie_walk.v gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_axi.v gha_egr.v gha_evc.v gha_dbg_probe.v gha_dbg_trigger.v gha_dbg_trace.v gha_dbg_regs.v gha_dbg_core.v gha_dbg.v gha_regs.v gha_top.v  fakeram7_256x256.v fakeram_256x128.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v 
reach: read_slang -I . --top gha_handoff_formal -G REACH=1 gha_handoff_formal.sv gha_fifo.v gha_set_index.v gha_secded_enc.v gha_secded_dec.v gha_plru.v gha_age_matrix.v gha_rr_arbiter.v gha_ram_sp.v gha_ram_1r1w.v gha_ingress.v gha_sf_issue.v gha_sf_lookup.v gha_sf_victim.v gha_sf_walk.v gha_sf.v gha_trk_alloc.v gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v gha_trk_retire.v gha_trk_atomic.v gha_trk.v gha_dec_table.v gha_dec.v gha_snp.v gha_bie.v gha_bie_walk.v gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_axi.v gha_egr.v gha_evc.v gha_dbg_probe.v gha_dbg_trigger.v gha_dbg_trace.v gha_dbg_regs.v gha_dbg_core.v gha_dbg.v gha_regs.v gha_top.v  fakeram7_256x256.v fakeram_256x128.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v 
prep -top gha_handoff_formal

[files]
formal/gha_handoff_formal.sv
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
rtl/lib/models/fakeram7_256x256.v
rtl/lib/models/fakeram_256x128.v
rtl/lib/models/fakeregfile_128x64.v
rtl/lib/models/fakeregfile_32x46.v
rtl/lib/models/fakeregfile_64x64.v
rtl/include/gha_defs.vh
rtl/include/gha_secded.vh
rtl/include/gha_sf.vh
