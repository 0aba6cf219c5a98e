+define+CLM_WIN_MAX=8
-f rtl/clm_rtl.f
