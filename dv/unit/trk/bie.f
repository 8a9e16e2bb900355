rtl/lib/gha_fifo.v
rtl/core/gha_bie.v
rtl/checkers/gha_bie_checker.sv
dv/unit/trk/tb_bie.sv
