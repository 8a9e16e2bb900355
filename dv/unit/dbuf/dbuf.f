+incdir+rtl/checkers
rtl/lib/gha_fifo.v
rtl/lib/gha_ram_1r1w.v
rtl/lib/models/fakeregfile_128x64.v
rtl/lib/models/fakeregfile_64x64.v
rtl/lib/models/fakeregfile_32x46.v
rtl/core/gha_dbuf_alu.v
rtl/core/gha_dbuf_exec.v
rtl/core/gha_dbuf.v
rtl/checkers/gha_dbuf_checker.sv
rtl/checkers/gha_dbuf_merge_checker.sv
rtl/checkers/gha_dbuf_alu_checker.sv
dv/unit/dbuf/tb_dbuf.sv
