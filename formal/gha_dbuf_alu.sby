[tasks]
add
logic
minmax
swap
compare
reach

[options]
mode prove
depth 5
reach: mode cover
reach: depth 8
timeout 600

[engines]
smtbmc yices

[script]
add: read_slang -I . --top gha_dbuf_alu_formal -G GROUP=0 gha_dbuf_alu_formal.sv gha_dbuf_alu.v
logic: read_slang -I . --top gha_dbuf_alu_formal -G GROUP=1 gha_dbuf_alu_formal.sv gha_dbuf_alu.v
minmax: read_slang -I . --top gha_dbuf_alu_formal -G GROUP=2 gha_dbuf_alu_formal.sv gha_dbuf_alu.v
swap: read_slang -I . --top gha_dbuf_alu_formal -G GROUP=3 gha_dbuf_alu_formal.sv gha_dbuf_alu.v
compare: read_slang -I . --top gha_dbuf_alu_formal -G GROUP=4 gha_dbuf_alu_formal.sv gha_dbuf_alu.v
reach: read_slang -I . --top gha_dbuf_alu_formal -G GROUP=2 gha_dbuf_alu_formal.sv gha_dbuf_alu.v
prep -top gha_dbuf_alu_formal

[files]
formal/gha_dbuf_alu_formal.sv
rtl/core/gha_dbuf_alu.v
rtl/include/gha_defs.vh
rtl/checkers/gha_dbuf_alu_ref.vh
