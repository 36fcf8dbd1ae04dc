-f rtl/common/common.f
-f rtl/syn/syn.f
