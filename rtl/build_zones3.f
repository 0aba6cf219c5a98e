+define+CLM_ZONES=3
-f rtl/clm_rtl.f
