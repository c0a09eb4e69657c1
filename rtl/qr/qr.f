rtl/qr/vtm_qr_pkg.sv
rtl/qr/vtm_qr_add.sv
rtl/qr/vtm_qr_mrot.sv
rtl/qr/vtm_qr_mrot3s.sv
rtl/qr/vtm_qr_ms2d.sv
rtl/qr/vtm_qr_ms4d.sv
rtl/qr/vtm_qr_ms3d.sv
rtl/qr/vtm_qr_csd.sv
rtl/qr/vtm_qr_proc2d.sv
rtl/qr/vtm_qr_proc4d.sv
rtl/qr/vtm_qr_proc3d.sv
rtl/qr/vtm_qr_bank.sv
rtl/qr/vtm_qr_seq.sv
rtl/qr/vtm_qr_bank_rd.sv
rtl/qr/vtm_qr_stage.sv
rtl/qr/vtm_qr_in_stage.sv
rtl/qr/vtm_qr_out_stage.sv
rtl/qr/vtm_qr_global_ctrl.sv
rtl/qr/vtm_qr_engine.sv
