rtl/common/vtm_sync_2ff.sv
rtl/common/vtm_rst_sync.sv
rtl/common/vtm_clk_gate.sv
rtl/common/vtm_ram_1p.sv
rtl/common/vtm_ram_1r1w.sv
rtl/common/vtm_ram_1r1w_wm.sv
rtl/common/vtm_pipe_reg.sv
rtl/common/vtm_skid.sv
rtl/common/vtm_fifo.sv
rtl/common/vtm_fifo_ram.sv
rtl/common/vtm_credit_cnt.sv
rtl/common/vtm_rr_arb.sv
rtl/common/vtm_wrr_arb.sv
rtl/common/vtm_cdc_handshake.sv
