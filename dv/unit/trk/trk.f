rtl/lib/gha_fifo.v
rtl/core/gha_trk_pick.v
rtl/core/gha_trk_queue.v
rtl/core/gha_trk_alloc.v
rtl/core/gha_trk_match.v
rtl/core/gha_trk_chain.v
rtl/core/gha_trk_retire.v
rtl/core/gha_trk_atomic.v
rtl/core/gha_trk.v
rtl/checkers/gha_trk_checker.sv
rtl/checkers/gha_trk_chain_checker.sv
dv/unit/trk/tb_trk.sv
