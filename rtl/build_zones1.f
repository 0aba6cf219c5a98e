+define+CLM_ZONES=1
-f rtl/clm_rtl.f
