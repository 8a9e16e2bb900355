-f rtl/gha_large_params.f
-f rtl/gha_rtl.f
