+define+CLM_NUM_CH=1
-f rtl/clm_rtl.f
