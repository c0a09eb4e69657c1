// vtm_rep_probe: bound into vtm_rz_dist (vtm_probe_bind.sv, replay builds only); copies the
// replay-to-distributor handshakes and the record-entry free pulse into a vtm_rep_probe_if
// instance and publishes its handle in vtm_probe_pkg.
module vtm_rep_probe
  import vtm_pkg::*;
#(
    parameter int unsigned NUM_QR = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic          [NUM_QR-1:0] rep_dist_valid_i,
    input logic          [NUM_QR-1:0] rep_dist_ready_i,
    input vtm_rep_vec_t  [NUM_QR-1:0] rep_dist_data_i,
    input logic                       rec_free_valid_i,
    input vtm_rec_free_t              rec_free_i
);
  vtm_rep_probe_if u_if (.clk_i(clk_i));

  assign u_if.rst_n = rst_ni;
  assign u_if.rec_free_valid = rec_free_valid_i;
  assign u_if.rec_free = rec_free_i;

  for (genvar e = 0; e < QR_LIMIT; e++) begin : gen_qr
    if (e < NUM_QR) begin : gen_on
      assign u_if.rep_dist_valid[e] = rep_dist_valid_i[e];
      assign u_if.rep_dist_ready[e] = rep_dist_ready_i[e];
      assign u_if.rep_dist_hdr[e]   = rep_dist_data_i[e].hdr;
      assign u_if.rep_dist_last[e]  = rep_dist_data_i[e].last;
    end else begin : gen_off
      assign u_if.rep_dist_valid[e] = 1'b0;
      assign u_if.rep_dist_ready[e] = 1'b0;
      assign u_if.rep_dist_hdr[e]   = '0;
      assign u_if.rep_dist_last[e]  = 1'b0;
    end
  end

  initial vtm_probe_pkg::rep_vif = u_if;
endmodule
