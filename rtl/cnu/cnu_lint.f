-f rtl/common/common.f
-f rtl/cnu/cnu.f
