-f rtl/clm_rtl.f
