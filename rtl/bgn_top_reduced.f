+define+BGN_REDUCED
-f rtl/bgn_top.f
