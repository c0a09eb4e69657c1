// Checkers of the rtl/common cells and their bind statements; a simulation that uses the
// cells adds this list (-f dv/common/common_chk.f) after rtl/vtm.f.
dv/common/vtm_hs_chk.sv
dv/common/vtm_sync_2ff_chk.sv
dv/common/vtm_rst_sync_chk.sv
dv/common/vtm_ram_1p_chk.sv
dv/common/vtm_ram_1r1w_chk.sv
dv/common/vtm_ram_1r1w_wm_chk.sv
dv/common/vtm_pipe_reg_chk.sv
dv/common/vtm_skid_chk.sv
dv/common/vtm_fifo_chk.sv
dv/common/vtm_fifo_ram_chk.sv
dv/common/vtm_credit_cnt_chk.sv
dv/common/vtm_rr_arb_chk.sv
dv/common/vtm_wrr_arb_chk.sv
dv/common/vtm_cdc_handshake_chk.sv
dv/common/vtm_sync_2ff_bind.sv
dv/common/vtm_rst_sync_bind.sv
dv/common/vtm_ram_1p_bind.sv
dv/common/vtm_ram_1r1w_bind.sv
dv/common/vtm_ram_1r1w_wm_bind.sv
dv/common/vtm_pipe_reg_bind.sv
dv/common/vtm_skid_bind.sv
dv/common/vtm_fifo_bind.sv
dv/common/vtm_fifo_ram_bind.sv
dv/common/vtm_credit_cnt_bind.sv
dv/common/vtm_rr_arb_bind.sv
dv/common/vtm_wrr_arb_bind.sv
dv/common/vtm_cdc_handshake_bind.sv
