rtl/core/gha_dec_table.v
rtl/core/gha_dec.v
rtl/checkers/gha_dec_checker.sv
dv/unit/dec/tb_dec.sv
