// vtm_qr_engine (netlist simulation): the engine's name, parameter and ports around its
//   gate-level netlist vtm_qr_engine_gates (make netlist-qr, written by dv/scripts/vtm_netlist.py
//   from the RTL of rtl/qr), so that tb_qr and the engine's port checker use it unchanged.
// Function: the netlist has no parameters; it was synthesized with MOD_MAX =
//   `VTM_NETLIST_QR_MOD_MAX (a define the build sets), and an instance asking for another value
//   stops the elaboration. All ports pass straight through.
// Latency: that of the netlist (the RTL's, when the two agree).
// Handshakes: tb_qr, qr_dist and qr_rep valid/ready, as the RTL.
module vtm_qr_engine
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter vtm_mod_e MOD_MAX = MOD_QAM256
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // Elements from the tile buffer, in the input schedule
    input  logic          tb_qr_valid_i,
    output logic          tb_qr_ready_o,
    input  vtm_qr_in_t    tb_qr_data_i,
    // R and z to the distributor, one vector per transfer
    output logic          qr_dist_valid_o,
    input  logic          qr_dist_ready_i,
    output vtm_qr_vec_t   qr_dist_data_o,
    // Direction record per H to the rotation replay
    output logic          qr_rep_valid_o,
    input  logic          qr_rep_ready_i,
    output vtm_dirrec_t   qr_rep_rec_o,
    // Header of the tile whose record is on qr_rep_rec_o
    output vtm_tile_hdr_t qr_rep_hdr_o
);

  localparam vtm_mod_e NetlistModMax = vtm_mod_e'(`VTM_NETLIST_QR_MOD_MAX);

  if (MOD_MAX != NetlistModMax) begin : gen_param_check
    // At elaboration (a warning only under -Wno-fatal) and again at time 0, which stops
    // the run: a test never passes on a netlist of other parameters.
    $fatal(
        1,
        "vtm_qr_engine: netlist synthesized for MOD_MAX %0d, instance asks for %0d",
        int'(NetlistModMax),
        int'(MOD_MAX)
    );
    initial
      $fatal(
          1,
          "vtm_qr_engine: netlist synthesized for MOD_MAX %0d, instance asks for %0d",
          int'(NetlistModMax),
          int'(MOD_MAX)
      );
  end

  vtm_qr_engine_gates u_gates (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tb_qr_valid_i  (tb_qr_valid_i),
      .tb_qr_ready_o  (tb_qr_ready_o),
      .tb_qr_data_i   (tb_qr_data_i),
      .qr_dist_valid_o(qr_dist_valid_o),
      .qr_dist_ready_i(qr_dist_ready_i),
      .qr_dist_data_o (qr_dist_data_o),
      .qr_rep_valid_o (qr_rep_valid_o),
      .qr_rep_ready_i (qr_rep_ready_i),
      .qr_rep_rec_o   (qr_rep_rec_o),
      .qr_rep_hdr_o   (qr_rep_hdr_o)
  );

endmodule
