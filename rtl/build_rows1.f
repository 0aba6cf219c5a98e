+define+CLM_ROWS=1
-f rtl/clm_rtl.f
