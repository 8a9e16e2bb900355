-f rtl/gha_small_params.f
-f rtl/gha_rtl.f
