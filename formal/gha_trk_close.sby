[tasks]
n32
n128

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
n32: read_slang -I . --top gha_trk_close_formal -G N_TRK=32 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
n128: read_slang -I . --top gha_trk_close_formal -G N_TRK=128 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
prep -top gha_trk_close_formal

[files]
formal/gha_trk_close_formal.sv
rtl/core/gha_trk_chain.v
rtl/core/gha_trk_match.v
rtl/core/gha_trk_pick.v
rtl/core/gha_trk_queue.v
rtl/include/gha_defs.vh
