+define+CLM_NUM_CH=4
-f rtl/clm_rtl.f
