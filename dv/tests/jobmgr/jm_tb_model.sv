// jm_tb_model: model of the tile buffers and of the distributor at the job manager's ports
//   (chapter "Interfaces between units": vtm_tile_cmd_t, slot free, tile order, record free).
// Function: per engine, takes tile commands with a random ready (cmd_pct percent, none while
//   tb_hold), marks the slot busy, counts the complex elements that the tile fetches of the
//   slot will write (nbytes / 4 per fetch) and, once the command's elems have all been fetched,
//   reads the slot out after a random delay and reports it free (one report per engine and
//   cycle; slots that are due together leave in random order, so reports are out of command
//   order). The distributor takes the tile-order FIFO in order: an entry is taken when the
//   tile it names (the tile commands are in the same order) has been read out, with a random
//   ready and never while dist_hold; it then hands the tile's vectors to the write DMA model
//   (tb_jobmgr_pkg::ret_q) and, for the last tile of a group with a record entry (TILE_Y with
//   group_last), reports the entry free a few cycles later.
//   With out_gap_i above 0 an engine reads a slot out at most once per out_gap_i cycles (an
//   engine that takes that long per tile, so its slots fill); 0 leaves the read-out unpaced.
//   rec_lat_i cycles are added to every record free report (a distributor that is slow to
//   finish its groups, so the record entries run out before the slots); 0 adds none.
// Checks: a command for a slot that is busy or not below SLOTS, more elements fetched into a
//   slot than its command announced, a fetch into a slot without a command.
// Latency: slot read out 4 to 30 cycles after its last fetch; record free rec_lat_i + 1 to
//   rec_lat_i + 8 cycles after the order entry is taken.
// Handshakes: tile command and tile order valid/ready; slot free and record free pulses.
module jm_tb_model
  import vtm_pkg::*;
  import tb_jobmgr_pkg::*;
#(
    parameter int unsigned NUM_QR = 2,
    parameter int unsigned SLOTS  = 4
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Tile commands
    input  logic            [NUM_QR-1:0]                cmd_valid_i,
    output logic            [NUM_QR-1:0]                cmd_ready_o,
    input  vtm_tile_cmd_t                               cmd_i,
    // Fetch port (taken tile fetches write slots)
    input  logic                                        fetch_valid_i,
    input  logic                                        fetch_ready_i,
    input  vtm_fetch_cmd_t                              fetch_i,
    // Slot free reports
    output logic            [NUM_QR-1:0]                slot_free_o,
    output logic            [NUM_QR-1:0][TB_SLOT_W-1:0] slot_free_slot_o,
    // Tile order FIFO and record free reports
    input  logic                                        order_valid_i,
    output logic                                        order_ready_o,
    input  vtm_dist_order_t                             order_i,
    output logic                                        rec_free_valid_o,
    output vtm_rec_free_t                               rec_free_o,
    // Controls
    input  int unsigned                                 cmd_pct_i,
    input  int unsigned                                 out_gap_i,
    input  int unsigned                                 rec_lat_i,
    input  logic                                        tb_hold_i,
    input  logic                                        dist_hold_i,
    output int unsigned                                 busy_slots_o,
    output int unsigned                                 errors_o
);

  typedef struct {
    vtm_tile_hdr_t hdr;
    int unsigned   engine;
    bit            read_out;
  } tile_t;

  bit            busy     [NUM_QR]       [TB_SLOTS_MAX];
  int unsigned   exp_elems[NUM_QR]       [TB_SLOTS_MAX];
  int unsigned   got_elems[NUM_QR]       [TB_SLOTS_MAX];
  longint        due      [NUM_QR]       [TB_SLOTS_MAX];  // -1: not complete
  int unsigned   tile_of  [NUM_QR]       [TB_SLOTS_MAX];  // index into tiles
  tile_t         tiles    [int unsigned];
  int unsigned   n_cmd;
  int unsigned   n_order;
  vtm_rec_free_t rf_q     [     $];
  longint        rf_due   [     $];
  longint        cycle;
  longint        last_out [NUM_QR];

  function automatic void clear();
    for (int e = 0; e < NUM_QR; e++) begin
      for (int s = 0; s < TB_SLOTS_MAX; s++) begin
        busy[e][s] = 1'b0;
        exp_elems[e][s] = 0;
        got_elems[e][s] = 0;
        due[e][s] = -1;
        tile_of[e][s] = 0;
      end
    end
    tiles.delete();
    n_cmd   = 0;
    n_order = 0;
    rf_q.delete();
    rf_due.delete();
  endfunction

  initial begin
    errors_o = 0;
    cycle = 0;
    for (int e = 0; e < NUM_QR; e++) last_out[e] = 0;
    clear();
    cmd_ready_o = '0;
    slot_free_o = '0;
    slot_free_slot_o = '0;
    order_ready_o = 1'b0;
    rec_free_valid_o = 1'b0;
    rec_free_o = '0;
    busy_slots_o = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear();
      cmd_ready_o      <= '0;
      slot_free_o      <= '0;
      order_ready_o    <= 1'b0;
      rec_free_valid_o <= 1'b0;
      busy_slots_o     <= 0;
    end else begin
      int unsigned nbusy;
      cycle++;
      // Tile commands taken.
      for (int e = 0; e < NUM_QR; e++) begin
        if (cmd_valid_i[e] && cmd_ready_o[e]) begin
          int unsigned s;
          s = cmd_i.slot;
          if (s >= SLOTS || busy[e][s]) begin
            $display("ERROR: tb model: tile command for engine %0d slot %0d (busy %0b, SLOTS %0d)",
                     e, s, (s < TB_SLOTS_MAX) ? busy[e][s] : 1'b0, SLOTS);
            errors_o++;
          end else begin
            busy[e][s] = 1'b1;
            exp_elems[e][s] = cmd_i.elems;
            got_elems[e][s] = 0;
            due[e][s] = -1;
            tile_of[e][s] = n_cmd;
            tiles[n_cmd] = '{hdr: cmd_i.hdr, engine: e, read_out: 1'b0};
            n_cmd++;
          end
        end
      end
      // Tile fetches write their slot.
      if (fetch_valid_i && fetch_ready_i && fetch_i.dest == FETCH_TILE) begin
        int unsigned e;
        int unsigned s;
        e = fetch_i.engine;
        s = fetch_i.slot;
        if (e >= NUM_QR || s >= SLOTS || !busy[e][s]) begin
          $display("ERROR: tb model: tile fetch into engine %0d slot %0d without a command", e, s);
          errors_o++;
        end else begin
          got_elems[e][s] += fetch_i.nbytes / 4;
          if (got_elems[e][s] > exp_elems[e][s]) begin
            $display("ERROR: tb model: engine %0d slot %0d: %0d elements fetched, command said %0d",
                     e, s, got_elems[e][s], exp_elems[e][s]);
            errors_o++;
          end else if (got_elems[e][s] == exp_elems[e][s]) begin
            due[e][s] = cycle + 4 + ($urandom % 27);
          end
        end
      end
      // Slot read out and reported free, one per engine and cycle, a random one of those due.
      slot_free_o <= '0;
      nbusy = 0;
      for (int e = 0; e < NUM_QR; e++) begin
        int unsigned cand[$];
        cand.delete();
        for (int s = 0; s < SLOTS; s++) begin
          if (busy[e][s]) nbusy++;
          if (busy[e][s] && due[e][s] >= 0 && due[e][s] <= cycle) cand.push_back(s);
        end
        if (cand.size() != 0 && (out_gap_i == 0 || cycle - last_out[e] >= longint'(out_gap_i)))
        begin
          int unsigned s;
          last_out[e] = cycle;
          s = cand[$urandom%cand.size()];
          busy[e][s] = 1'b0;
          due[e][s] = -1;
          tiles[tile_of[e][s]].read_out = 1'b1;
          slot_free_o[e] <= 1'b1;
          slot_free_slot_o[e] <= TB_SLOT_W'(s);
        end
      end
      busy_slots_o <= nbusy;
      // Distributor: tile order entries in order, once their tile was read out.
      if (order_valid_i && order_ready_o) begin
        tile_t t;
        t = tiles[n_order];
        ret_q.push_back('{ctx: t.hdr.ctx, nvec: t.hdr.nvec});
        if (t.hdr.kind == TILE_Y && t.hdr.group_last) begin
          rf_q.push_back('{engine: QR_IDX_W'(t.engine), rec: t.hdr.rec});
          rf_due.push_back(cycle + 1 + ($urandom % 8) + longint'(rec_lat_i));
        end
        tiles.delete(n_order);
        n_order++;
      end
      order_ready_o <= !dist_hold_i && tiles.exists(
          n_order
      ) && tiles[n_order].read_out && ($urandom % 4) != 0;
      rec_free_valid_o <= 1'b0;
      if (rf_q.size() != 0 && rf_due[0] <= cycle) begin
        rec_free_valid_o <= 1'b1;
        rec_free_o <= rf_q.pop_front();
        void'(rf_due.pop_front());
      end
      for (int e = 0; e < NUM_QR; e++) begin
        cmd_ready_o[e] <= !tb_hold_i && (($urandom % 100) < cmd_pct_i);
      end
    end
  end

endmodule
