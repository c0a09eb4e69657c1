// Design files of the job manager unit testbench: the package, the common cells, the register
// file package and the job manager (a planted-bug copy replaces this list).
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/jobmgr/jobmgr.f
