-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/tilebuf/tilebuf.f
-f rtl/regs/regs.f
-f rtl/cdc/cdc.f
-f rtl/jobmgr/jobmgr.f
-f rtl/lane/lane.f
-f rtl/qr/qr.f
-f rtl/replay/replay.f
-f rtl/rddma/rddma.f
-f rtl/wrdma/wrdma.f
-f rtl/reorder/reorder.f
-f rtl/dist/dist.f
-f rtl/dbg/dbg.f
-f rtl/top/top.f
