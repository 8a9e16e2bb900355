[tasks]
beat0
beat1
reach

[options]
mode prove
depth 2
reach: mode cover
reach: depth 16
timeout 600

[engines]
smtbmc yices

[script]
beat0: read_slang --single-unit -I . --top gha_dbuf_formal -G BEAT=0 -G BYTE=0 gha_dbuf_lanes.sv gha_dbuf_formal.sv gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
reach: read_slang --single-unit -I . --top gha_dbuf_formal -G BEAT=1 -G BYTE=1 gha_dbuf_lanes.sv gha_dbuf_formal.sv gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
beat1: read_slang --single-unit -I . --top gha_dbuf_formal -G BEAT=1 -G BYTE=1 gha_dbuf_lanes.sv gha_dbuf_formal.sv gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
prep -top gha_dbuf_formal

[files]
formal/gha_dbuf_lanes.sv
formal/gha_dbuf_formal.sv
rtl/core/gha_dbuf_alu.v
rtl/core/gha_dbuf_exec.v
rtl/core/gha_dbuf.v
rtl/lib/gha_fifo.v
rtl/lib/gha_ram_1r1w.v
rtl/include/gha_defs.vh
