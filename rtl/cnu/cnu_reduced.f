+define+BGN_REDUCED_NM
-f rtl/cnu/cnu_lint.f
