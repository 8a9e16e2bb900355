[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I . --top gha_sf_formal gha_sf_formal.sv gha_sf.v gha_sf_issue.v gha_sf_lookup.v gha_sf_victim.v gha_sf_walk.v gha_plru.v gha_secded_enc.v gha_secded_dec.v gha_ram_sp.v gha_set_index.v
prep -top gha_sf_formal

[files]
formal/gha_sf_formal.sv
rtl/core/gha_sf.v
rtl/core/gha_sf_issue.v
rtl/core/gha_sf_lookup.v
rtl/core/gha_sf_victim.v
rtl/core/gha_sf_walk.v
rtl/lib/gha_plru.v
rtl/lib/gha_secded_enc.v
rtl/lib/gha_secded_dec.v
rtl/lib/gha_ram_sp.v
rtl/lib/gha_set_index.v
rtl/include/gha_defs.vh
rtl/include/gha_sf.vh
rtl/include/gha_secded.vh
