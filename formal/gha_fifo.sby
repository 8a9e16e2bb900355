[tasks]
depth3
depth4

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
depth3: read_slang -I . --top gha_fifo_formal -G WIDTH=4 -G DEPTH=3 gha_fifo_formal.sv gha_fifo.v
depth4: read_slang -I . --top gha_fifo_formal -G WIDTH=4 -G DEPTH=4 gha_fifo_formal.sv gha_fifo.v
prep -top gha_fifo_formal

[files]
formal/gha_fifo_formal.sv
rtl/lib/gha_fifo.v
