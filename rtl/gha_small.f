-f rtl/gha_small_params.f
-f rtl/gha_rtl.f
-f rtl/gha_sim.f
