-f rtl/common/common.f
-f rtl/reg/reg.f
