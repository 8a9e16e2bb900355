[tasks]
n32
n128
hold32
hold128
reach
reach_hold
plain
delay
timed
sched32
sched128

[options]
n32: mode prove
n32: depth 2
n128: mode prove
n128: depth 2
hold32: mode prove
hold32: depth 3
hold128: mode prove
hold128: depth 3
reach: mode cover
reach: depth 12
reach_hold: mode cover
reach_hold: depth 12
plain: mode bmc
plain: depth 14
delay: mode bmc
delay: depth 25
timed: mode bmc
timed: depth 24
sched32: mode bmc
sched32: depth 52
sched128: mode bmc
sched128: depth 150
timeout 600

[engines]
smtbmc yices

[script]
n32: read_slang -I . --top gha_trk_close_formal -G N_TRK=32 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
n128: read_slang -I . --top gha_trk_close_formal -G N_TRK=128 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
hold32: read_slang -I . --top gha_trk_close_formal -G N_TRK=32 -G CHECK=3 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
hold128: read_slang -I . --top gha_trk_close_formal -G N_TRK=128 -G CHECK=3 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
reach: read_slang -I . --top gha_trk_close_formal -G N_TRK=32 -G CHECK=1 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
reach_hold: read_slang -I . --top gha_trk_close_formal -G N_TRK=8 -G CHECK=1 -G LINE_BITS=2 -G COVER_HOLD=1 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
plain: read_slang -I . --top gha_trk_close_formal -G N_TRK=4 -G CHECK=2 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
delay: read_slang -I . --top gha_trk_close_formal -G N_TRK=4 -G CHECK=2 -G READY_DELAY=6 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
timed: read_slang -I . --top gha_trk_close_formal -G N_TRK=8 -G CHECK=2 -G READY_DELAY=5 -G WAKE_DELAY=11 -G UNLINKED_DELAY=12 -G LINE_GAP=5 -G REUSE_DELAY=6 -G RC_BASE=2 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
sched32: read_slang -I . --top gha_trk_close_formal -G N_TRK=32 -G CHECK=2 -G READY_DELAY=5 -G WAKE_DELAY=11 -G UNLINKED_DELAY=12 -G LINE_GAP=5 -G REUSE_DELAY=6 -G RC_BASE=4 -G LINE_BITS=3 -G SCHEDULE=1 -G SCHEDULE_HEAD=12 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
sched128: read_slang -I . --top gha_trk_close_formal -G N_TRK=128 -G CHECK=2 -G READY_DELAY=5 -G WAKE_DELAY=11 -G UNLINKED_DELAY=12 -G LINE_GAP=5 -G REUSE_DELAY=6 -G RC_BASE=16 -G LINE_BITS=3 -G SCHEDULE=1 -G SCHEDULE_HEAD=24 gha_trk_close_formal.sv gha_trk_chain.v gha_trk_match.v gha_trk_pick.v gha_trk_queue.v
prep -top gha_trk_close_formal

[files]
formal/gha_trk_close_formal.sv
rtl/core/gha_trk_chain.v
rtl/core/gha_trk_match.v
rtl/core/gha_trk_pick.v
rtl/core/gha_trk_queue.v
rtl/include/gha_defs.vh
