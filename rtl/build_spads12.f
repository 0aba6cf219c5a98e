+define+CLM_SPADS=12
-f rtl/clm_rtl.f
