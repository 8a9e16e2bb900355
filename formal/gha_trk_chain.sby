[tasks]
order
once
progress
reach
link
run
pass_append
run_recall
place

[options]
mode prove
order: depth 3
once: depth 3
progress: depth 5
place: depth 3
reach: mode cover
reach: depth 24
link: mode cover
link: depth 14
run: mode cover
run: depth 16
pass_append: mode cover
pass_append: depth 16
run_recall: mode cover
run_recall: depth 20
order: timeout 600
once: timeout 600
progress: timeout 600
place: timeout 600
reach: timeout 1800
link: timeout 1800
run: timeout 1800
pass_append: timeout 1800
run_recall: timeout 1800

[engines]
smtbmc yices

[script]
order: read_slang -I . --top gha_trk_chain_formal -G N_TRK=4 -G SF_SETS=16 -G GROUP=0 gha_trk_chain_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
once: read_slang -I . --top gha_trk_chain_formal -G N_TRK=4 -G SF_SETS=16 -G GROUP=1 gha_trk_chain_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
progress: read_slang -I . --top gha_trk_chain_formal -G N_TRK=4 -G SF_SETS=16 -G GROUP=2 -G RECALL=0 gha_trk_chain_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
reach: read_slang -I . --top gha_trk_chain_formal -G N_TRK=4 -G SF_SETS=16 -G GROUP=3 gha_trk_chain_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
link: read_slang -I . --top gha_trk_chain_formal -G N_TRK=4 -G SF_SETS=16 -G GROUP=4 gha_trk_chain_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
run: read_slang -I . --top gha_trk_chain_formal -G N_TRK=4 -G SF_SETS=16 -G GROUP=5 -G RECALL=0 gha_trk_chain_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
pass_append: read_slang -I . --top gha_trk_chain_formal -G N_TRK=4 -G SF_SETS=16 -G GROUP=6 -G RECALL=0 gha_trk_chain_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
run_recall: read_slang -I . --top gha_trk_chain_formal -G N_TRK=4 -G SF_SETS=16 -G GROUP=7 gha_trk_chain_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
place: read_slang -I . --top gha_trk_chain_formal -G N_TRK=4 -G SF_SETS=16 -G GROUP=8 gha_trk_chain_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
prep -top gha_trk_chain_formal

[files]
formal/gha_trk_chain_formal.sv
rtl/core/gha_trk_chain.v
rtl/core/gha_trk_match.v
rtl/core/gha_trk_pick.v
rtl/core/gha_trk_queue.v
rtl/include/gha_defs.vh
