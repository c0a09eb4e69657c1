// Every bound checker of the block and its bind statement, for a simulation or lint of vtm_top
// (either configuration wrapper): add this list after the design, e.g.
//   verilator --lint-only -f rtl/vtm.f -f rtl/top/top.f -f dv/checkers/checkers.f
//     --top-module vtm_top_macro
// Order: the shared handshake checker and the rtl/common checkers first (common_chk.f), then the
// unit checkers, each checker module before its bind file. A checker file without a bind file
// of its own holds its bind statement at its end.
// The top-level port checkers (vtm_top_axi_chk, vtm_top_apb_chk) are bound by
// dv/tb/vtm_top_bind.sv, and dv/tb/dv_top.f lists those three files as well: a build that reads
// dv/tb/dv_top.f takes them from there and this list without its last three lines.
//
// rtl/common cells and vtm_hs_chk
-f dv/common/common_chk.f
// Read DMA, write DMA, output reorder, R/z distributor
-f dv/checkers/rtl_dma_chk.f
// Detection lane: DP unit and last-level/LLR unit, then the lane top and the level stage
-f dv/checkers/lane_dp_llr_chk.f
dv/checkers/vtm_lane_chk.sv
dv/checkers/vtm_kb_level_chk.sv
dv/checkers/vtm_kb_sorter_chk.sv
dv/checkers/vtm_kb_nc_chk.sv
dv/checkers/vtm_kb_dpq_chk.sv
dv/checkers/vtm_lane_bind.sv
dv/checkers/vtm_kb_level_bind.sv
dv/checkers/vtm_kb_sorter_bind.sv
dv/checkers/vtm_kb_nc_bind.sv
dv/checkers/vtm_kb_dpq_bind.sv
// APB crossing, register file, job manager, tile buffer, QR engine (bind inside each file)
dv/checkers/vtm_apb_cdc_chk.sv
dv/checkers/vtm_regs_chk.sv
dv/checkers/vtm_job_mgr_chk.sv
// The ring controller's state-table properties: the formal proof's module. It assumes that the
// first cycle is in reset, so a simulation must hold the unit's reset from time 0 (the job
// manager's unit testbench does; the top-level testbench, whose units take their reset from the
// reset synchroniser's flop, does not bind it).
dv/formal/vtm_ring_ctrl_fv.sv
dv/checkers/vtm_job_mgr_bw_chk.sv
dv/checkers/vtm_job_mgr_disp_chk.sv
dv/checkers/vtm_tile_buf_chk.sv
dv/checkers/vtm_qr_engine_chk.sv
dv/checkers/vtm_qr_engine_stage_chk.sv
dv/checkers/vtm_qr_engine_bank_chk.sv
dv/checkers/vtm_qr_engine_proc3d_chk.sv
dv/checkers/vtm_qr_engine_ready_chk.sv
// Rotation replay: its checkers, then their binds
dv/checkers/vtm_rot_replay_chk.sv
dv/checkers/vtm_rot_replay_pipe_chk.sv
dv/checkers/vtm_rot_replay_bind.sv
// Debug unit: checker, then its bind
dv/checkers/vtm_dbg_chk.sv
dv/checkers/vtm_dbg_bind.sv
// Clock gating of vtm_top (bind inside the file)
dv/checkers/vtm_top_cg_chk.sv
// Record entries of vtm_top: the distributor's R RAM and the job manager's allocation (bind
// inside the file)
dv/checkers/vtm_rz_dist_rec_chk.sv
// Port checkers of vtm_top (AXI4 manager, APB4 subordinate) and their binds
dv/checkers/vtm_top_axi_chk.sv
dv/checkers/vtm_top_apb_chk.sv
dv/tb/vtm_top_bind.sv
