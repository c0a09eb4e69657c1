// Design files of the write DMA unit testbench: the shared package, the rtl/common cells and
// the unit. A planted-bug run passes a list of its own copy instead (TB_WRDMA_RTL_F).
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/wrdma/wrdma.f
