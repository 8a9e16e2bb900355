[tasks]
beat0
beat1
reach
exec
exec_reach
stash0
stash1
stash_reach

[options]
mode prove
beat0: depth 2
beat1: depth 2
exec: depth 6
reach: mode cover
reach: depth 16
exec_reach: mode cover
exec_reach: depth 24
stash0: depth 2
stash1: depth 2
stash_reach: mode cover
stash_reach: depth 24
beat0: timeout 600
beat1: timeout 600
exec: timeout 600
reach: timeout 1800
exec_reach: timeout 1800
stash0: timeout 600
stash1: timeout 600
stash_reach: timeout 1800

[engines]
beat0: smtbmc yices
beat1: smtbmc yices
reach: smtbmc yices
exec: smtbmc bitwuzla
exec_reach: smtbmc bitwuzla
stash0: smtbmc yices
stash1: smtbmc yices
stash_reach: smtbmc yices

[script]
beat0: read_slang --single-unit -I . --top gha_dbuf_formal -G N_TRK=2 -G BEAT=0 -G BYTE=0 gha_dbuf_lanes.sv gha_dbuf_formal.sv gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
reach: read_slang --single-unit -I . --top gha_dbuf_formal -G N_TRK=2 -G BEAT=1 -G BYTE=1 -G GROUP=2 gha_dbuf_lanes.sv gha_dbuf_formal.sv gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
beat1: read_slang --single-unit -I . --top gha_dbuf_formal -G N_TRK=2 -G BEAT=1 -G BYTE=1 gha_dbuf_lanes.sv gha_dbuf_formal.sv gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
exec: read_slang --single-unit -I . --top gha_dbuf_formal -G N_TRK=2 -G GROUP=1 gha_dbuf_lanes.sv gha_dbuf_formal.sv gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
exec_reach: read_slang --single-unit -I . --top gha_dbuf_formal -G N_TRK=2 -G GROUP=3 gha_dbuf_lanes.sv gha_dbuf_formal.sv gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
stash0: read_slang --single-unit -I . --top gha_dbuf_formal -G N_TRK=2 -G BEAT=0 -G BYTE=0 -G GROUP=4 gha_dbuf_lanes.sv gha_dbuf_formal.sv gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
stash1: read_slang --single-unit -I . --top gha_dbuf_formal -G N_TRK=2 -G BEAT=1 -G BYTE=1 -G GROUP=4 gha_dbuf_lanes.sv gha_dbuf_formal.sv gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
stash_reach: read_slang --single-unit -I . --top gha_dbuf_formal -G N_TRK=2 -G BEAT=1 -G BYTE=1 -G GROUP=5 gha_dbuf_lanes.sv gha_dbuf_formal.sv gha_dbuf_alu.v gha_dbuf_exec.v gha_dbuf.v gha_fifo.v gha_ram_1r1w.v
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
rtl/checkers/gha_dbuf_alu_ref.vh
