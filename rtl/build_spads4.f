+define+CLM_SPADS=4
-f rtl/clm_rtl.f
