// vtm_top_probe: bound into vtm_top (vtm_probe_bind.sv); copies the internal handshakes, the
// ring control pulses and the ring states that the top-level tests observe into a
// vtm_top_probe_if instance and publishes its handle in vtm_probe_pkg. No logic of its own
// besides widening to the largest configuration.
module vtm_top_probe
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
#(
    parameter int unsigned NUM_QR    = 2,
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned NUM_RINGS = 8
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic           [   NUM_QR-1:0] jm_tb_cmd_valid_i,
    input logic           [   NUM_QR-1:0] jm_tb_cmd_ready_i,
    input vtm_tile_cmd_t                  jm_tb_cmd_i,
    input logic           [   NUM_QR-1:0] tb_qr_valid_i,
    input logic           [   NUM_QR-1:0] tb_qr_ready_i,
    input vtm_qr_in_t     [   NUM_QR-1:0] tb_qr_data_i,
    input logic           [   NUM_QR-1:0] qr_dist_valid_i,
    input logic           [   NUM_QR-1:0] qr_dist_ready_i,
    input vtm_qr_vec_t    [   NUM_QR-1:0] qr_dist_data_i,
    input logic           [NUM_LANES-1:0] dist_lane_valid_i,
    input vtm_lane_in_t                   dist_lane_data_i,
    input logic           [NUM_LANES-1:0] lane_rob_valid_i,
    input logic           [NUM_LANES-1:0] lane_rob_ready_i,
    input vtm_lane_out_t  [NUM_LANES-1:0] lane_rob_data_i,
    input logic                           rob_dist_free_i,
    input logic                           rob_wr_valid_i,
    input logic                           rob_wr_ready_i,
    input vtm_wr_vec_t                    rob_wr_vec_i,
    input logic                           wr_jm_retire_valid_i,
    input vtm_retire_t                    wr_jm_retire_i,
    input vtm_ctx_mask_t                  kill_mask_i,
    input vtm_ring_cmd_t  [NUM_RINGS-1:0] ring_cmd_i,
    input vtm_ring_stat_t [NUM_RINGS-1:0] ring_stat_i
);
  vtm_top_probe_if u_if (.clk_i(clk_i));

  assign u_if.num_qr = NUM_QR;
  assign u_if.num_lanes = NUM_LANES;
  assign u_if.num_rings = NUM_RINGS;
  assign u_if.rst_n = rst_ni;
  assign u_if.jm_tb_cmd = jm_tb_cmd_i;
  assign u_if.dist_lane_valid = LANES_LIMIT'(dist_lane_valid_i);
  assign u_if.dist_lane_tag = dist_lane_data_i.tag;
  assign u_if.lane_rob_valid = LANES_LIMIT'(lane_rob_valid_i);
  assign u_if.lane_rob_ready = LANES_LIMIT'(lane_rob_ready_i);
  assign u_if.rob_dist_free = rob_dist_free_i;
  assign u_if.rob_wr_valid = rob_wr_valid_i;
  assign u_if.rob_wr_ready = rob_wr_ready_i;
  assign u_if.rob_wr_tag = rob_wr_vec_i.tag;
  assign u_if.wr_jm_retire_valid = wr_jm_retire_valid_i;
  assign u_if.wr_jm_retire = wr_jm_retire_i;
  assign u_if.kill_mask = kill_mask_i;

  for (genvar e = 0; e < QR_LIMIT; e++) begin : gen_qr
    if (e < NUM_QR) begin : gen_on
      assign u_if.jm_tb_cmd_valid[e] = jm_tb_cmd_valid_i[e];
      assign u_if.jm_tb_cmd_ready[e] = jm_tb_cmd_ready_i[e];
      assign u_if.tb_qr_valid[e] = tb_qr_valid_i[e];
      assign u_if.tb_qr_ready[e] = tb_qr_ready_i[e];
      assign u_if.tb_qr_data[e] = tb_qr_data_i[e];
      assign u_if.qr_dist_valid[e] = qr_dist_valid_i[e];
      assign u_if.qr_dist_ready[e] = qr_dist_ready_i[e];
      assign u_if.qr_dist_hdr[e] = qr_dist_data_i[e].hdr;
      assign u_if.qr_dist_vec[e] = qr_dist_data_i[e].vec;
      assign u_if.qr_dist_last[e] = qr_dist_data_i[e].last;
    end else begin : gen_off
      assign u_if.jm_tb_cmd_valid[e] = 1'b0;
      assign u_if.jm_tb_cmd_ready[e] = 1'b0;
      assign u_if.tb_qr_valid[e] = 1'b0;
      assign u_if.tb_qr_ready[e] = 1'b0;
      assign u_if.tb_qr_data[e] = '0;
      assign u_if.qr_dist_valid[e] = 1'b0;
      assign u_if.qr_dist_ready[e] = 1'b0;
      assign u_if.qr_dist_hdr[e] = '0;
      assign u_if.qr_dist_vec[e] = '0;
      assign u_if.qr_dist_last[e] = 1'b0;
    end
  end

  for (genvar l = 0; l < LANES_LIMIT; l++) begin : gen_lane
    if (l < NUM_LANES) begin : gen_on
      assign u_if.lane_rob_tag[l] = lane_rob_data_i[l].tag;
    end else begin : gen_off
      assign u_if.lane_rob_tag[l] = '0;
    end
  end

  for (genvar r = 0; r < RINGS_LIMIT; r++) begin : gen_ring
    if (r < NUM_RINGS) begin : gen_on
      assign u_if.ring_cmd[r]   = ring_cmd_i[r];
      assign u_if.ring_state[r] = ring_stat_i[r].state;
    end else begin : gen_off
      assign u_if.ring_cmd[r]   = '0;
      assign u_if.ring_state[r] = RING_IDLE;
    end
  end

  initial vtm_probe_pkg::top_vif = u_if;
endmodule
