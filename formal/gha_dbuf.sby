[tasks]
beat0
beat1

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
beat0: read_slang -I . --top gha_dbuf_formal -G BEAT=0 -G BYTE=0 gha_dbuf_formal.sv gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
beat1: read_slang -I . --top gha_dbuf_formal -G BEAT=1 -G BYTE=31 gha_dbuf_formal.sv gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
prep -top gha_dbuf_formal
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
formal/gha_dbuf_formal.sv
rtl/core/gha_dbuf.v
rtl/lib/gha_fifo.v
rtl/lib/gha_ram_1r1w.v
rtl/include/gha_defs.vh
