-f rtl/common/common.f
-f rtl/cmd/cmd.f
