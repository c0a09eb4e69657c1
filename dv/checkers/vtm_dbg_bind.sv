// Binds vtm_dbg_chk into every vtm_dbg instance; the internal points of the event block, the
// counter bank, the trace and the capture are named through the instance hierarchy.
bind vtm_dbg vtm_dbg_chk #(
    .NUM_QR     (NUM_QR),
    .NUM_LANES  (NUM_LANES),
    .NCLS       (NCLS),
    .TRACE_DEPTH(TRACE_DEPTH)
) u_vtm_dbg_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cdc_regs_req_valid_i(cdc_regs_req_valid_i),
    .win                 (win),
    .dbg_regs_rsp_o      (dbg_regs_rsp_o),
    .r_last_take         (u_evt.r_last_take),
    .b_take              (u_evt.b_take),
    .tb_out_tile         (u_evt.tb_out_tile),
    .qr_out_tile         (u_evt.qr_out_tile),
    .lane_out_take       (u_evt.lane_out_take),
    .rd_out_q            (u_evt.rd_out_q),
    .wr_out_q            (u_evt.wr_out_q),
    .tb_busy             (u_evt.tb_busy_v),
    .qr_busy             (u_evt.qr_busy_v),
    .lane_busy           (u_evt.lane_busy_v),
    .run_q               (u_cnt.run_q),
    .cnt_clear           (u_cnt.clear),
    .cnt_wr              (u_cnt.cnt_wr),
    .cnt_q               (u_cnt.cnt_q),
    .cnt_inc             (cnt_inc),
    .trc_clear           (u_trace.clear),
    .trc_wrapped_q       (u_trace.wrapped_q),
    .trc_wptr_q          (u_trace.wptr_q),
    .trc_count_q         (u_trace.count_q),
    .trc_dropped_q       (u_trace.dropped_q),
    .trace_full_o        (dbg_regs_trace_full_o),
    .trc_grant           (u_trace.grant),
    .cap_armed_q         (u_cap.armed_q),
    .cap_pending_q       (u_cap.pending_q),
    .cap_done_q          (u_cap.done_q)
);
