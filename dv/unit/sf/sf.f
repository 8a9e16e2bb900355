rtl/lib/gha_set_index.v
rtl/lib/gha_secded_enc.v
rtl/lib/gha_secded_dec.v
rtl/lib/gha_plru.v
rtl/lib/gha_ram_sp.v
rtl/lib/models/fakeram7_256x256.v
rtl/lib/models/fakeram_256x128.v
rtl/core/gha_sf_issue.v
rtl/core/gha_sf_lookup.v
rtl/core/gha_sf_victim.v
rtl/core/gha_sf_walk.v
rtl/core/gha_sf.v
rtl/checkers/gha_sf_checker.sv
dv/unit/sf/tb_gha_sf.sv
