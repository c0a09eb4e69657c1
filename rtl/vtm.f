-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/cdc/cdc.f
-f rtl/jobmgr/jobmgr.f
