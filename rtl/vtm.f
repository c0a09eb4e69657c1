-f rtl/pkg/pkg.f
-f rtl/common/common.f
