+define+CLM_NUM_CH=32
-f rtl/clm_rtl.f
