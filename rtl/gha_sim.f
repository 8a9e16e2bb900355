+incdir+rtl/checkers
rtl/lib/models/fakeram7_256x256.v
rtl/lib/models/fakeram_256x128.v
rtl/lib/models/fakeregfile_32x46.v
rtl/lib/models/fakeregfile_64x64.v
rtl/lib/models/fakeregfile_128x64.v
rtl/checkers/gha_ingress_checker.sv
rtl/checkers/gha_sf_checker.sv
rtl/checkers/gha_trk_checker.sv
rtl/checkers/gha_trk_chain_checker.sv
rtl/checkers/gha_dec_checker.sv
rtl/checkers/gha_snp_checker.sv
rtl/checkers/gha_bie_checker.sv
rtl/checkers/gha_bie_walk_checker.sv
rtl/checkers/gha_dbuf_checker.sv
rtl/checkers/gha_dbuf_merge_checker.sv
rtl/checkers/gha_dbuf_alu_checker.sv
rtl/checkers/gha_axi_checker.sv
rtl/checkers/gha_egr_checker.sv
rtl/checkers/gha_evc_checker.sv
rtl/checkers/gha_regs_checker.sv
rtl/checkers/gha_fifo_checker.sv
rtl/checkers/gha_ingress_offer_checker.sv
rtl/checkers/gha_sf_stage_checker.sv
rtl/checkers/gha_dbg_checker.sv
rtl/checkers/gha_handoff_checker.sv
