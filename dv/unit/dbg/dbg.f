rtl/lib/models/fakeram_256x128.v
rtl/lib/models/fakeram7_256x256.v
rtl/lib/gha_ram_sp.v
rtl/core/gha_dbg_probe.v
rtl/core/gha_dbg_trigger.v
rtl/core/gha_dbg_trace.v
rtl/core/gha_dbg_regs.v
rtl/core/gha_dbg_core.v
rtl/core/gha_dbg.v
rtl/checkers/gha_dbg_checker.sv
dv/unit/dbg/tb_dbg.sv
