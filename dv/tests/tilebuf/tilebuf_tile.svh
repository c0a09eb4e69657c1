// tilebuf_tile: one tile of the tile-buffer test, TILE_H or TILE_Y: sizes and header, the sample
// of every slot element, the read plan (fetches of H, for TILE_H, and of the y vectors split
// into bursts and beats at a chosen lane alignment, with error beats) and, written from the
// specification of the slot layout and the input schedule, the order in which the tile buffer
// must present the slot elements: a TILE_H tile to the QR engine one element per transfer, a
// TILE_Y tile (elems = nvec * NR, y vector k at TB_Y_OFFSET + k * NR) to the rotation replay one
// y vector per transfer.
class tilebuf_tile;
  int unsigned id;
  vtm_tile_hdr_t hdr;
  int unsigned nr;
  int unsigned nt;
  int unsigned nvec;
  int unsigned elems;
  vtm_tile_kind_e kind;
  int unsigned cmd_idx;  // position in command order since the last reset (scoreboard)
  logic [TB_SLOT_W-1:0] slot;
  bit y_run;  // one fetch for all y vectors (Y_STRIDE = NR * 4), else one fetch per vector
  logic [31:0] val[TB_SLOT_ELEMS];  // sample of each slot element
  bit elem_err[TB_SLOT_ELEMS];  // element written by a beat whose err flag is set
  bit err;  // OR of the err flags of the tile's beats
  int unsigned beats_left;
  int unsigned n_fetches;
  bit unaligned;  // some fetch starts or ends inside a beat
  // Planning knobs (set by the stimulus).
  int unsigned align_mode;  // 0 random lane alignment, 1 aligned starts, 2 unaligned starts
  int unsigned err_permille;  // per burst
  int unsigned near_4k_permille;  // per fetch: start just below a 4 KB boundary
  // Times (tb_tilebuf_if.cyc).
  longint unsigned alloc_cyc;
  longint unsigned last_beat_cyc;  // cycle in which the tile's last beat was presented
  longint unsigned accept_cyc;  // cycle of the command transfer
  longint unsigned first_offer_cyc;  // first element offered to the QR engine
  longint unsigned first_xfer_cyc;
  longint unsigned last_xfer_cyc;
  bit started;  // first element or vector offered (scoreboard)
  bit drained;  // last element or vector taken (scoreboard)
  tilebuf_tile prev_same;  // the tile before it on its own port (scoreboard)
  tilebuf_burst bursts[$];

  function new(int unsigned id, int unsigned nr, int unsigned nt, int unsigned nvec,
               vtm_tile_kind_e kind = TILE_H);
    this.id = id;
    this.nr = nr;
    this.nt = nt;
    this.nvec = nvec;
    this.kind = kind;
    elems = (kind == TILE_Y) ? nvec * nr : nr * nt + nvec * nr;
    y_run = 1'b1;
    align_mode = 0;
    err_permille = 0;
    near_4k_permille = 0;
    err = 1'b0;
    started = 0;
    drained = 0;
    cmd_idx = 0;
    foreach (val[e]) val[e] = $urandom;
    foreach (elem_err[e]) elem_err[e] = 1'b0;
    hdr = tb_tilebuf_rand_hdr();
    hdr.kind = kind;
    hdr.params.nt = NT_W'(nt);
    hdr.params.nr = NR_W'(nr);
    hdr.nvec = YT_W'(nvec);
  endfunction

  function vtm_tile_cmd_t cmd();
    vtm_tile_cmd_t c;
    c.hdr   = hdr;
    c.slot  = slot;
    c.elems = (TB_ELEM_W + 1)'(elems);
    return c;
  endfunction

  // Slot element of output position pos, from the input schedule: for row i = 0 .. NR-1,
  // H[i][0 .. NT-1] (elements i*NT + j), then element i of each y vector k
  // (TB_Y_OFFSET + k*NR + i).
  function int unsigned sched_elem(int unsigned pos);
    int unsigned row_len;
    int unsigned i;
    int unsigned c;
    row_len = nt + nvec;
    i = pos / row_len;
    c = pos % row_len;
    if (c < nt) return i * nt + c;
    return TB_Y_OFFSET + (c - nt) * nr + i;
  endfunction

  // Slot element of element i of y vector k (slot layout, both kinds).
  function int unsigned y_elem(int unsigned k, int unsigned i);
    return TB_Y_OFFSET + k * nr + i;
  endfunction

  // Start byte address of one fetch: 4-byte aligned, lane offset by align_mode.
  function logic [AXI_AW-1:0] fetch_addr(int unsigned lanes);
    logic [AXI_AW-1:0] a;
    int unsigned off;
    a = {$urandom, $urandom};
    a[AXI_AW-1:32] = '0;
    if ((($urandom % 1000) < near_4k_permille)) begin
      a[11:0] = 12'(4096 - 4 * (1 + $urandom % (3 * lanes)));
    end
    a[1:0] = 2'b00;
    off = int'(a[2+:2]) % lanes;
    if (align_mode == 1) off = 0;
    if (align_mode == 2 && off == 0) off = 1;
    a = a - AXI_AW'(4 * (int'(a[2+:2]) % lanes)) + AXI_AW'(4 * off);
    return a;
  endfunction

  // Splits one fetch (first slot element e0, count elements, start address addr) into bursts
  // at 16 beats and at 4 KB boundaries and appends them to bursts.
  function void plan_fetch(int unsigned e0, int unsigned count, logic [AXI_AW-1:0] addr,
                           int unsigned lanes);
    int unsigned off;
    int unsigned nbeats;
    logic [AXI_AW-1:0] base;
    tilebuf_burst b;
    off = int'((addr >> 2) % lanes);
    base = addr - AXI_AW'(4 * off);
    nbeats = (off + count + lanes - 1) / lanes;
    n_fetches++;
    if (off != 0 || ((off + count) % lanes) != 0) unaligned = 1'b1;
    b = null;
    for (int unsigned k = 0; k < nbeats; k++) begin
      logic [AXI_AW-1:0] ba;
      vtm_tb_beat_t bt;
      logic [AXI_DW_MAX-1:0] d;
      ba = base + AXI_AW'(k * lanes * 4);
      if (b == null || b.beat.size() == AXI_BURST_MAX || ba[11:0] == 12'd0) begin
        if (b != null) bursts.push_back(b);
        b = new(this);
      end
      bt = '0;
      bt.slot = slot;
      bt.engine = QR_IDX_W'($urandom);
      bt.elem_lane0 = TB_ELEM_W'(int'(e0) - int'(off) + int'(k * lanes));
      for (int w = 0; w < AXI_DW_MAX / 32; w++) d[32*w+:32] = $urandom;
      for (int unsigned j = 0; j < lanes; j++) begin
        int unsigned pos;
        pos = k * lanes + j;
        if (pos >= off && pos < off + count) begin
          bt.lane_valid[j] = 1'b1;
          d[32*j+:32] = val[e0+pos-off];
        end
      end
      b.beat.push_back(bt);
      b.data.push_back(d);
    end
    if (b != null) bursts.push_back(b);
  endfunction

  // Builds the read plan for slot s: the H fetch (TILE_H only), then the y run or one fetch per
  // vector; marks error beats (a whole burst or one beat of it) with probability err_permille
  // per burst.
  function void plan(logic [TB_SLOT_W-1:0] s, int unsigned lanes);
    int unsigned first_y_burst;
    slot = s;
    bursts.delete();
    n_fetches = 0;
    unaligned = 1'b0;
    if (kind == TILE_H) plan_fetch(0, nr * nt, fetch_addr(lanes), lanes);
    if (y_run) begin
      plan_fetch(TB_Y_OFFSET, nvec * nr, fetch_addr(lanes), lanes);
    end else begin
      for (int unsigned k = 0; k < nvec; k++) begin
        plan_fetch(TB_Y_OFFSET + k * nr, nr, fetch_addr(lanes), lanes);
      end
    end
    beats_left = 0;
    foreach (bursts[n]) begin
      beats_left += bursts[n].beat.size();
      if (($urandom % 1000) < err_permille) begin
        bit whole;
        int unsigned pick;
        whole = 1'($urandom);
        pick  = $urandom % bursts[n].beat.size();
        foreach (bursts[n].beat[k]) begin
          if (whole || k == int'(pick)) begin
            bursts[n].beat[k].err = 1'b1;
            err = 1'b1;
            for (int unsigned j = 0; j < lanes; j++) begin
              if (bursts[n].beat[k].lane_valid[j]) begin
                elem_err[TB_ELEM_W'(int'(bursts[n].beat[k].elem_lane0)+int'(j))] = 1'b1;
              end
            end
          end
        end
      end
    end
  endfunction

  function string sprint();
    return $sformatf(
        "tile %0d %s slot %0d %0dx%0d nvec=%0d elems=%0d y_run=%0d err=%0d bursts=%0d",
        id,
        (kind == TILE_Y) ? "TILE_Y" : "TILE_H",
        slot,
        nr,
        nt,
        nvec,
        elems,
        y_run,
        err,
        bursts.size()
    );
  endfunction
endclass
