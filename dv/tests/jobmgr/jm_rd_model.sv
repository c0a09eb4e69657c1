// jm_rd_model: model of the read DMA at the job manager's ports (chapter "Interfaces between
//   units", read path).
// Function: takes fetch commands with a random ready (ready_pct percent of the cycles). A
//   descriptor fetch (64 bytes, 64-byte aligned) is answered after a random latency with its
//   AXI_DW/8-byte beats, beat index 0 .. 64/(AXI_DW/8)-1, last on the final one, data from
//   tb_jobmgr_pkg::mem; a beat listed in tb_jobmgr_pkg::desc_err_beat for that address returns
//   with err. Descriptor reads are answered in command order, one beat per cycle at most, with
//   random gaps (none while desc_burst: then one beat per cycle, as soon as desc_hold is low);
//   desc_hold stops the answers (a read stays outstanding). A tile fetch is logged
//   (tile_fetch_o pulse, for the scoreboard and the tile buffer model); when rd_err_ring_i names
//   the fetch's ring (a ring index below NUM_RINGS) a read error pulse for that fetch follows a
//   few cycles later, once per arming (rd_err_arm_i pulse).
// Checks: command fields (nbytes, alignment), at most one descriptor read of a ring outstanding.
// Latency: descriptor data 3 to 12 cycles after the command; read error 2 to 5 cycles.
// Handshakes: fetch port valid/ready; beats, read errors and tile_fetch_o are pulses.
module jm_rd_model
  import vtm_pkg::*;
  import tb_jobmgr_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 8,
    parameter int unsigned AXI_DW    = 128
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Fetch commands from the job manager
    input  logic                        fetch_valid_i,
    output logic                        fetch_ready_o,
    input  vtm_fetch_cmd_t              fetch_i,
    // Descriptor beats to the job manager
    output logic                        desc_valid_o,
    output vtm_desc_beat_t              desc_beat_o,
    output logic           [AXI_DW-1:0] desc_data_o,
    // Read errors of tile fetches
    output logic                        err_valid_o,
    output vtm_rd_err_t                 err_o,
    // Controls from the test
    input  int unsigned                 ready_pct_i,
    input  logic                        desc_hold_i,
    input  logic                        desc_burst_i,
    input  int unsigned                 rd_err_ring_i,
    input  logic                        rd_err_arm_i,
    // Log of taken tile fetches
    output logic                        tile_fetch_o,
    output int unsigned                 errors_o
);

  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned Beats = DESC_BYTES / BeatBytes;

  typedef struct {
    addr_t       addr;
    int unsigned ring;
    longint      due;
  } rd_req_t;

  rd_req_t     desc_q     [        $];
  int unsigned outstanding[NUM_RINGS];
  int unsigned beat_idx;
  longint      cycle;
  bit          err_armed;
  rd_req_t     err_q      [        $];
  vtm_rd_err_t err_info_q [        $];

  initial begin
    errors_o = 0;
    fetch_ready_o = 1'b0;
    desc_valid_o = 1'b0;
    desc_beat_o = '0;
    desc_data_o = '0;
    err_valid_o = 1'b0;
    err_o = '0;
    tile_fetch_o = 1'b0;
    beat_idx = 0;
    cycle = 0;
    err_armed = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) outstanding[r] = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q.delete();
      err_q.delete();
      err_info_q.delete();
      for (int r = 0; r < NUM_RINGS; r++) outstanding[r] = 0;
      fetch_ready_o <= 1'b0;
      desc_valid_o  <= 1'b0;
      err_valid_o   <= 1'b0;
      tile_fetch_o  <= 1'b0;
      beat_idx  = 0;
      err_armed = 1'b0;
    end else begin
      cycle++;
      if (rd_err_arm_i) err_armed = 1'b1;
      tile_fetch_o <= 1'b0;
      // Command taken in this cycle.
      if (fetch_valid_i && fetch_ready_o) begin
        if (fetch_i.dest == FETCH_DESC) begin
          rd_req_t q;
          if (fetch_i.nbytes != 13'(DESC_BYTES) || fetch_i.addr[5:0] != 0) begin
            $display("ERROR: rd model: descriptor fetch of %0d bytes at %h", fetch_i.nbytes,
                     fetch_i.addr);
            errors_o++;
          end
          if (int'(fetch_i.ring) >= NUM_RINGS) begin
            $display("ERROR: rd model: descriptor fetch for ring %0d", fetch_i.ring);
            errors_o++;
          end else begin
            if (outstanding[fetch_i.ring] != 0) begin
              $display("ERROR: rd model: second descriptor read of ring %0d outstanding",
                       fetch_i.ring);
              errors_o++;
            end
            outstanding[fetch_i.ring]++;
          end
          q.addr = fetch_i.addr;
          q.ring = fetch_i.ring;
          q.due  = cycle + 3 + ($urandom % 10);
          desc_q.push_back(q);
        end else begin
          tile_fetch_o <= 1'b1;
          if (fetch_i.nbytes == 0 || fetch_i.nbytes[1:0] != 0 || fetch_i.addr[1:0] != 0) begin
            $display("ERROR: rd model: tile fetch of %0d bytes at %h", fetch_i.nbytes,
                     fetch_i.addr);
            errors_o++;
          end
          if (err_armed && int'(fetch_i.ring) == int'(rd_err_ring_i)) begin
            vtm_rd_err_t e;
            rd_req_t q;
            err_armed = 1'b0;
            e.ctx = fetch_i.ctx;
            e.addr = fetch_i.addr;
            q.addr = fetch_i.addr;
            q.ring = fetch_i.ring;
            q.due = cycle + 2 + ($urandom % 4);
            err_q.push_back(q);
            err_info_q.push_back(e);
          end
        end
      end
      fetch_ready_o <= ($urandom % 100) < ready_pct_i;
      // Descriptor beats, head read first.
      desc_valid_o  <= 1'b0;
      if (desc_q.size() != 0 && !desc_hold_i && desc_q[0].due <= cycle
          && (desc_burst_i || ($urandom % 4) != 0)) begin
        vtm_desc_beat_t b;
        logic [AXI_DW-1:0] d;
        addr_t a;
        b.ring = RING_W'(desc_q[0].ring);
        b.beat = 3'(beat_idx);
        b.last = (beat_idx == Beats - 1);
        b.err = desc_err_beat.exists(desc_q[0].addr) && desc_err_beat[desc_q[0].addr] == beat_idx;
        a = desc_q[0].addr + addr_t'(beat_idx * BeatBytes);
        for (int unsigned l = 0; l < AXI_DW / 32; l++) d[32*l+:32] = mem_rd(a + addr_t'(4 * l));
        // A beat with an error carries no defined data.
        if (b.err) d = {AXI_DW / 32{$urandom}};
        desc_valid_o <= 1'b1;
        desc_beat_o  <= b;
        desc_data_o  <= d;
        beat_idx++;
        if (beat_idx == Beats) begin
          beat_idx = 0;
          if (outstanding[desc_q[0].ring] != 0) outstanding[desc_q[0].ring]--;
          void'(desc_q.pop_front());
        end
      end
      // Read errors of tile fetches.
      err_valid_o <= 1'b0;
      if (err_q.size() != 0 && err_q[0].due <= cycle) begin
        err_valid_o <= 1'b1;
        err_o <= err_info_q[0];
        void'(err_q.pop_front());
        void'(err_info_q.pop_front());
      end
    end
  end

  // Descriptor reads still outstanding (for the tests' waits).
  function automatic int unsigned desc_pending();
    return desc_q.size();
  endfunction

endmodule
