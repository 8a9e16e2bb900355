rtl/lib/gha_fifo.v
rtl/lib/gha_ram_1r1w.v
rtl/lib/models/fakeregfile_128x64.v
rtl/lib/models/fakeregfile_64x64.v
rtl/lib/models/fakeregfile_32x46.v
rtl/core/gha_snp.v
rtl/checkers/gha_snp_checker.sv
dv/unit/snp/tb_snp.sv
