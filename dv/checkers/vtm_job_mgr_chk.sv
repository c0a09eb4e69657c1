// vtm_job_mgr_chk: assertions for vtm_job_mgr, bound into every instance (bind below).
// Function: vtm_hs_chk on every valid/ready interface of the unit (fetch port, tile commands,
//   tile order, status write, and the internal descriptor command, tile fetch and per-ring
//   status requests); one-hot-or-zero grants (ring tile takes, descriptor and status request
//   takes, engine tile command valids), grants only to requesters, descriptor beats only for a
//   ring that is loading, command field ranges, and kill mask bits only for built contexts.
//   Single-step: a shadow of each ring's step credit, kept from the register map's rules, must
//   match the tile generator's request while single-step applies.
//   Ring starts: the start command (enable_set) comes without drain_req, abort_req and step_req,
//   and a ring in IDLE, STOPPED or HALTED keeps its state unless it receives one.
//   The slot credits, arbiters, the tile-order FIFO and the skid buffer carry the checkers of
//   rtl/common (dv/common).
module vtm_job_mgr_chk
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_jm_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 8,
    parameter int unsigned NUM_QR    = 2,
    parameter int unsigned SLOTS     = 2,
    parameter int unsigned REC_DEPTH = 8
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    // Ports of the unit
    input logic                            jm_rd_fetch_valid_o,
    input logic                            jm_rd_fetch_ready_i,
    input vtm_fetch_cmd_t                  jm_rd_fetch_o,
    input logic            [   NUM_QR-1:0] jm_tb_cmd_valid_o,
    input logic            [   NUM_QR-1:0] jm_tb_cmd_ready_i,
    input vtm_tile_cmd_t                   jm_tb_cmd_o,
    input logic                            jm_dist_order_valid_o,
    input logic                            jm_dist_order_ready_i,
    input vtm_dist_order_t                 jm_dist_order_o,
    input logic                            dist_jm_rec_free_valid_i,
    input vtm_rec_free_t                   dist_jm_rec_free_i,
    input logic            [CTX_LIMIT-1:0] ctx_free,
    input logic                            jm_wr_status_valid_o,
    input logic                            jm_wr_status_ready_i,
    input vtm_status_wr_t                  jm_wr_status_o,
    input vtm_ctx_mask_t                   jm_kill_mask_o,
    // Internal interfaces
    input logic                            desc_cmd_valid,
    input logic                            desc_cmd_ready,
    input vtm_fetch_cmd_t                  desc_cmd,
    input logic                            tile_fetch_valid,
    input logic                            tile_fetch_ready,
    input vtm_fetch_cmd_t                  tile_fetch,
    input logic            [NUM_RINGS-1:0] desc_req,
    input logic            [NUM_RINGS-1:0] desc_req_take,
    input logic            [NUM_RINGS-1:0] dc_busy,
    input logic                            beat_valid,
    input vtm_desc_beat_t                  beat,
    input logic            [NUM_RINGS-1:0] tile_valid,
    input logic            [NUM_RINGS-1:0] tile_take,
    input vtm_jm_tile_t    [NUM_RINGS-1:0] tile,
    input logic            [NUM_RINGS-1:0] sw_req,
    input logic            [NUM_RINGS-1:0] sw_take,
    input vtm_status_wr_t  [NUM_RINGS-1:0] sw,
    // Single-step and ring starts: ring registers and states, accepted aborts, tile generator
    // control and requests
    input vtm_ring_cfg_t   [NUM_RINGS-1:0] regs_jm_ring_cfg_i,
    input vtm_ring_cmd_t   [NUM_RINGS-1:0] regs_jm_ring_cmd_i,
    input vtm_ring_stat_t  [NUM_RINGS-1:0] jm_regs_ring_stat_o,
    input vtm_jm_dbg_evt_t [NUM_RINGS-1:0] jm_dbg_evt_o,
    input vtm_jm_desc_t    [NUM_RINGS-1:0] dc_desc,
    input logic            [NUM_RINGS-1:0] gen_start,
    input logic            [NUM_RINGS-1:0] gen_stop,
    input logic            [NUM_RINGS-1:0] gen_busy,
    input logic            [NUM_RINGS-1:0] tile_req
);

  localparam int unsigned CtxBuilt = NUM_RINGS * CTX_PER_RING;

  // ---------------------------------------------------------------------------------------------
  // Valid/ready interfaces.
  // ---------------------------------------------------------------------------------------------
  vtm_hs_chk #(
      .WIDTH($bits(vtm_fetch_cmd_t))
  ) u_fetch_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(jm_rd_fetch_valid_o),
      .ready_i(jm_rd_fetch_ready_i),
      .data_i (jm_rd_fetch_o)
  );

  for (genvar e = 0; e < NUM_QR; e++) begin : gen_tb_hs
    vtm_hs_chk #(
        .WIDTH($bits(vtm_tile_cmd_t))
    ) u_tb_cmd_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(jm_tb_cmd_valid_o[e]),
        .ready_i(jm_tb_cmd_ready_i[e]),
        .data_i (jm_tb_cmd_o)
    );
  end

  vtm_hs_chk #(
      .WIDTH($bits(vtm_dist_order_t))
  ) u_order_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(jm_dist_order_valid_o),
      .ready_i(jm_dist_order_ready_i),
      .data_i (jm_dist_order_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Record entries: a shadow of the allocated entries per engine, built from the tile commands
  // (a TILE_H command that opens a group allocates its entry), the distributor's reports and the
  // freed contexts. An entry is never allocated twice, every TILE_Y command names the entry and
  // generation of its context's open group and goes to that group's engine, and a report names
  // an allocated entry whose group was closed.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                open;
    logic [QR_IDX_W-1:0] eng;
    logic [REC_W-1:0]    rec;
    logic                gen;
  } vtm_chk_grp_t;

  logic          [   NUM_QR-1:0][REC_DEPTH_MAX-1:0] sh_alloc_q;
  logic          [   NUM_QR-1:0][REC_DEPTH_MAX-1:0] sh_closed_q;
  vtm_chk_grp_t  [CTX_LIMIT-1:0]                    sh_grp_q;
  logic                                             cmd_take;
  logic          [ QR_IDX_W-1:0]                    cmd_eng;
  vtm_tile_hdr_t                                    cmd_hdr;

  assign cmd_take = (jm_tb_cmd_valid_o & jm_tb_cmd_ready_i) != '0;
  assign cmd_hdr  = jm_tb_cmd_o.hdr;
  always_comb begin
    cmd_eng = '0;
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      if (jm_tb_cmd_valid_o[e]) begin
        cmd_eng = QR_IDX_W'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_alloc_q  <= '0;
      sh_closed_q <= '0;
      sh_grp_q    <= '0;
    end else begin
      if (dist_jm_rec_free_valid_i) begin
        sh_alloc_q[dist_jm_rec_free_i.engine][dist_jm_rec_free_i.rec]  <= 1'b0;
        sh_closed_q[dist_jm_rec_free_i.engine][dist_jm_rec_free_i.rec] <= 1'b0;
      end
      for (int unsigned c = 0; c < CTX_LIMIT; c++) begin
        if (ctx_free[c]) begin
          if (sh_grp_q[c].open) begin
            sh_alloc_q[sh_grp_q[c].eng][sh_grp_q[c].rec] <= 1'b0;
          end
          sh_grp_q[c].open <= 1'b0;
        end
      end
      if (cmd_take && (cmd_hdr.kind == TILE_H) && !cmd_hdr.group_last) begin
        sh_alloc_q[cmd_eng][cmd_hdr.rec] <= 1'b1;
        sh_grp_q[cmd_hdr.ctx] <= '{
            open: 1'b1,
            eng: cmd_eng,
            rec: cmd_hdr.rec,
            gen: cmd_hdr.rec_gen
        };
      end
      if (cmd_take && (cmd_hdr.kind == TILE_Y) && cmd_hdr.group_last) begin
        sh_grp_q[cmd_hdr.ctx].open <= 1'b0;
        sh_closed_q[cmd_eng][cmd_hdr.rec] <= 1'b1;
      end
    end
  end

  a_rec_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_take && (cmd_hdr.kind == TILE_H) && !cmd_hdr.group_last |->
      (32'(cmd_hdr.rec) < REC_DEPTH) && !sh_alloc_q[cmd_eng][cmd_hdr.rec]
      && !sh_grp_q[cmd_hdr.ctx].open)
  else $error("%m: record entry %0d of engine %0d allocated twice", cmd_hdr.rec, cmd_eng);

  a_rec_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_take && (cmd_hdr.kind == TILE_Y) |-> sh_grp_q[cmd_hdr.ctx].open
      && (sh_grp_q[cmd_hdr.ctx].eng == cmd_eng) && (sh_grp_q[cmd_hdr.ctx].rec == cmd_hdr.rec)
      && (sh_grp_q[cmd_hdr.ctx].gen == cmd_hdr.rec_gen))
  else $error("%m: TILE_Y tile not on its group's engine and record entry");

  a_rec_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_take && (cmd_hdr.kind == TILE_H) && cmd_hdr.group_last |->
      (cmd_hdr.rec == '0) && !cmd_hdr.rec_gen && !sh_grp_q[cmd_hdr.ctx].open)
  else $error("%m: single-tile group with a record entry, or inside an open group");

  a_rec_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dist_jm_rec_free_valid_i |-> sh_alloc_q[dist_jm_rec_free_i.engine][dist_jm_rec_free_i.rec]
      && sh_closed_q[dist_jm_rec_free_i.engine][dist_jm_rec_free_i.rec])
  else $error("%m: record-free report for an entry that is not allocated or whose group is open");

  vtm_hs_chk #(
      .WIDTH($bits(vtm_status_wr_t))
  ) u_status_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(jm_wr_status_valid_o),
      .ready_i(jm_wr_status_ready_i),
      .data_i (jm_wr_status_o)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_fetch_cmd_t))
  ) u_desc_cmd_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(desc_cmd_valid),
      .ready_i(desc_cmd_ready),
      .data_i (desc_cmd)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_fetch_cmd_t))
  ) u_tile_fetch_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tile_fetch_valid),
      .ready_i(tile_fetch_ready),
      .data_i (tile_fetch)
  );

  for (genvar r = 0; r < NUM_RINGS; r++) begin : gen_ring
    vtm_hs_chk #(
        .WIDTH($bits(vtm_status_wr_t))
    ) u_sw_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(sw_req[r]),
        .ready_i(sw_take[r]),
        .data_i (sw[r])
    );

    // A tile offer may be withdrawn when its job is killed, but never changes while offered.
    a_tile_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tile_valid[r] && !tile_take[r] |=> !tile_valid[r] || $stable(
        tile[r]
    ))
    else $error("%m: ring %0d tile changed while offered", r);

    a_desc_take_loads :
    assert property (@(posedge clk_i) disable iff (!rst_ni) desc_req_take[r] |=> dc_busy[r])
    else $error("%m: ring %0d descriptor fetch taken but the buffer is not loading", r);
  end

  // ---------------------------------------------------------------------------------------------
  // One-hot selects and grants.
  // ---------------------------------------------------------------------------------------------
  a_tile_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      tile_take
  ) && ((tile_take & ~tile_valid) == '0))
  else $error("%m: tile take not one-hot or not offered");

  a_desc_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      desc_req_take
  ) && ((desc_req_take & ~desc_req) == '0))
  else $error("%m: descriptor take not one-hot or not requested");

  a_sw_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      sw_take
  ) && ((sw_take & ~sw_req) == '0))
  else $error("%m: status take not one-hot or not requested");

  a_tb_valid_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(jm_tb_cmd_valid_o))
  else $error("%m: tile command valid for more than one engine");

  // ---------------------------------------------------------------------------------------------
  // Beats, command fields, kill mask.
  // ---------------------------------------------------------------------------------------------
  a_beat_for_loading_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid |-> (32'(beat.ring) < NUM_RINGS) && dc_busy[beat.ring])
  else $error("%m: descriptor beat for ring %0d, which is not loading", beat.ring);

  a_fetch_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jm_rd_fetch_valid_o |-> (jm_rd_fetch_o.addr[1:0] == 2'b00) &&
      (jm_rd_fetch_o.nbytes[1:0] == 2'b00) && (jm_rd_fetch_o.nbytes != '0) &&
      ((jm_rd_fetch_o.dest == FETCH_TILE) ||
       ((jm_rd_fetch_o.nbytes == FETCH_LEN_W'(DESC_BYTES)) && (jm_rd_fetch_o.addr[5:0] == '0))))
  else $error("%m: fetch command with illegal address or length");

  a_tile_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (jm_tb_cmd_valid_o != '0) |-> (jm_tb_cmd_o.hdr.nvec != '0) &&
      (32'(jm_tb_cmd_o.hdr.nvec) <= Y_PER_TILE) && (32'(jm_tb_cmd_o.elems) <= TB_SLOT_ELEMS)
      && (32'(jm_tb_cmd_o.slot) < SLOTS))
  else $error("%m: tile command with illegal vector or element count");

  a_status_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jm_wr_status_valid_o |-> (jm_wr_status_o.data[15:4] == '0) &&
      (jm_wr_status_o.addr[5:0] == 6'(4 * DW_STATUS)))
  else $error("%m: status write with reserved bits or a wrong word address");

  // ---------------------------------------------------------------------------------------------
  // Single-step credit (register map, ring CTRL): single-step applies while STEP_MODE is 1 or
  // a job with descriptor flag 3 is in the tile generator. A STEP gives one credit (at most
  // one is held), a dispatched tile uses it, a STEP in that cycle gives the next; the credit is
  // dropped while single-step does not apply, on an accepted abort and while the generator's
  // job is killed. While single-step applies, the generator requests (has a tile or is forming
  // one) exactly when the shadow holds a credit, and no tile is taken without one.
  // ---------------------------------------------------------------------------------------------
  logic [NUM_RINGS-1:0] sh_step_flag_q;
  logic [NUM_RINGS-1:0] sh_step_on;
  logic [NUM_RINGS-1:0] sh_credit_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      sh_step_on[r] = regs_jm_ring_cfg_i[r].single_step | (sh_step_flag_q[r] & gen_busy[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_step_flag_q <= '0;
      sh_credit_q    <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        if (gen_start[r]) begin
          sh_step_flag_q[r] <= dc_desc[r].flags.step;
        end
        if (!sh_step_on[r] || jm_dbg_evt_o[r].abort_acc || gen_stop[r]) begin
          sh_credit_q[r] <= 1'b0;
        end else if (regs_jm_ring_cmd_i[r].step_req) begin
          sh_credit_q[r] <= 1'b1;
        end else if (tile_take[r]) begin
          sh_credit_q[r] <= 1'b0;
        end
      end
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : gen_step
    a_step_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sh_step_on[r] && gen_busy[r] && !gen_stop[r] |-> (tile_req[r] == sh_credit_q[r]) &&
        (!tile_take[r] || sh_credit_q[r]))
    else
      $error(
          "%m: ring %0d single-step request %0b, shadow credit %0b", r, tile_req[r], sh_credit_q[r]
      );
  end

  // ---------------------------------------------------------------------------------------------
  // Ring starts (register map, ring CTRL, ENABLE; ring state table): the register file sends the
  // start command only for a CTRL write with ENABLE = 1 and DRAIN, ABORT and STEP 0, and a ring
  // leaves IDLE, STOPPED or HALTED only in the cycle after a start command.
  // ---------------------------------------------------------------------------------------------
  // The previous cycle's state and condition are flops (as in the ring controller's proof), so
  // that every operand of a_start_only is read in the same region.
  for (genvar r = 0; r < NUM_RINGS; r++) begin : gen_ring_start
    logic            cfg_state;
    logic            start_cmd;
    logic            past_ok_q;
    logic            hold_q;  // the previous cycle: IDLE, STOPPED or HALTED and no start command
    vtm_ring_state_e st_q;
    assign cfg_state = (jm_regs_ring_stat_o[r].state == RING_IDLE) ||
        (jm_regs_ring_stat_o[r].state == RING_STOPPED) ||
        (jm_regs_ring_stat_o[r].state == RING_HALTED);
    assign start_cmd = regs_jm_ring_cmd_i[r].enable_set;

    always_ff @(posedge clk_i) begin
      past_ok_q <= rst_ni;
      hold_q    <= cfg_state && !start_cmd;
      st_q      <= jm_regs_ring_stat_o[r].state;
    end

    a_start_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(start_cmd && (regs_jm_ring_cmd_i[r].drain_req || regs_jm_ring_cmd_i[r].abort_req ||
          regs_jm_ring_cmd_i[r].step_req)))
    else $error("%m: ring %0d start command with DRAIN, ABORT or STEP", r);

    a_start_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(past_ok_q && hold_q) || (jm_regs_ring_stat_o[r].state == st_q))
    else $error("%m: ring %0d left IDLE, STOPPED or HALTED without a start command", r);
  end

  if (CtxBuilt < CTX_LIMIT) begin : gen_kill_range
    a_kill_built :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        jm_kill_mask_o[CTX_LIMIT-1:CtxBuilt] == '0)
    else $error("%m: kill mask bit of a context that is not built");
  end

endmodule

bind vtm_job_mgr vtm_job_mgr_chk #(
    .NUM_RINGS(NUM_RINGS),
    .NUM_QR   (NUM_QR),
    .SLOTS    (SLOTS),
    .REC_DEPTH(REC_DEPTH)
) u_vtm_job_mgr_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .jm_rd_fetch_valid_o     (jm_rd_fetch_valid_o),
    .jm_rd_fetch_ready_i     (jm_rd_fetch_ready_i),
    .jm_rd_fetch_o           (jm_rd_fetch_o),
    .jm_tb_cmd_valid_o       (jm_tb_cmd_valid_o),
    .jm_tb_cmd_ready_i       (jm_tb_cmd_ready_i),
    .jm_tb_cmd_o             (jm_tb_cmd_o),
    .jm_dist_order_valid_o   (jm_dist_order_valid_o),
    .jm_dist_order_ready_i   (jm_dist_order_ready_i),
    .jm_dist_order_o         (jm_dist_order_o),
    .dist_jm_rec_free_valid_i(dist_jm_rec_free_valid_i),
    .dist_jm_rec_free_i      (dist_jm_rec_free_i),
    .ctx_free                (ctx_free),
    .jm_wr_status_valid_o    (jm_wr_status_valid_o),
    .jm_wr_status_ready_i    (jm_wr_status_ready_i),
    .jm_wr_status_o          (jm_wr_status_o),
    .jm_kill_mask_o          (jm_kill_mask_o),
    .desc_cmd_valid          (desc_cmd_valid),
    .desc_cmd_ready          (desc_cmd_ready),
    .desc_cmd                (desc_cmd),
    .tile_fetch_valid        (tile_fetch_valid),
    .tile_fetch_ready        (tile_fetch_ready),
    .tile_fetch              (tile_fetch),
    .desc_req                (desc_req),
    .desc_req_take           (desc_req_take),
    .dc_busy                 (dc_busy),
    .beat_valid              (beat_valid),
    .beat                    (beat),
    .tile_valid              (tile_valid),
    .tile_take               (tile_take),
    .tile                    (tile),
    .sw_req                  (sw_req),
    .sw_take                 (sw_take),
    .sw                      (sw),
    .regs_jm_ring_cfg_i      (regs_jm_ring_cfg_i),
    .regs_jm_ring_cmd_i      (regs_jm_ring_cmd_i),
    .jm_regs_ring_stat_o     (jm_regs_ring_stat_o),
    .jm_dbg_evt_o            (jm_dbg_evt_o),
    .dc_desc                 (dc_desc),
    .gen_start               (gen_start),
    .gen_stop                (gen_stop),
    .gen_busy                (gen_busy),
    .tile_req                (tile_req)
);
