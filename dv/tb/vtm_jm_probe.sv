// vtm_jm_probe: bound into vtm_job_mgr (vtm_probe_bind.sv, replay builds only); publishes the
// job manager's REC_DEPTH (record entries per QR engine) in vtm_probe_pkg. The entries
// themselves are followed from the tile commands and free pulses (vtm_rec_monitor), not read
// from the job manager.
module vtm_jm_probe #(
    parameter int unsigned REC_DEPTH = 8
) (
    input logic clk_i
);
  initial vtm_probe_pkg::rec_depth = REC_DEPTH;
endmodule
