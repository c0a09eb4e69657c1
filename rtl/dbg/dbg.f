rtl/dbg/vtm_dbg_pkg.sv
rtl/dbg/vtm_dbg_evt.sv
rtl/dbg/vtm_dbg_cnt.sv
rtl/dbg/vtm_dbg_trace.sv
rtl/dbg/vtm_dbg_cap.sv
rtl/dbg/vtm_dbg.sv
