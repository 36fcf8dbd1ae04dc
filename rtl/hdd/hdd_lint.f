-f rtl/common/common.f
-f rtl/hdd/hdd.f
