[tasks]
order
credit
offer
throttle

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
order: read_slang -I . --top gha_ingress_formal -G N_REQ=2 -G SF_SETS=16 -G GROUP=0 gha_ingress_formal.sv gha_ingress.v gha_age_matrix.v gha_set_index.v
credit: read_slang -I . --top gha_ingress_formal -G N_REQ=2 -G SF_SETS=16 -G GROUP=1 gha_ingress_formal.sv gha_ingress.v gha_age_matrix.v gha_set_index.v
throttle: read_slang -I . --top gha_ingress_formal -G N_REQ=2 -G SF_SETS=16 -G GROUP=3 gha_ingress_formal.sv gha_ingress.v gha_age_matrix.v gha_set_index.v
offer: read_slang -I . --top gha_ingress_formal -G N_REQ=2 -G SF_SETS=16 -G GROUP=2 -G LINE_BITS=1 gha_ingress_formal.sv gha_ingress.v gha_age_matrix.v gha_set_index.v
prep -top gha_ingress_formal

[files]
formal/gha_ingress_formal.sv
rtl/core/gha_ingress.v
rtl/lib/gha_age_matrix.v
rtl/lib/gha_set_index.v
rtl/include/gha_defs.vh
