-f rtl/common/common.f
-f rtl/pwr/pwr.f
