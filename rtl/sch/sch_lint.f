-f rtl/common/common.f
-f rtl/sch/sch.f
