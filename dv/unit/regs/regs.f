rtl/core/gha_regs.v
rtl/core/gha_evc.v
rtl/checkers/gha_regs_checker.sv
rtl/checkers/gha_evc_checker.sv
dv/unit/regs/tb_regs.sv
