+define+CLM_NUM_CH=21
+define+CLM_ZONES=3
-f rtl/clm_rtl.f
