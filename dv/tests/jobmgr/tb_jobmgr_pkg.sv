// tb_jobmgr_pkg: types, memory and reference model of the vtm_job_mgr unit testbench.
// Function: the descriptor memory that the read DMA model serves (word addressed, little
//   endian, unwritten words read 0) with the descriptor read errors to inject; a job as the
//   tests describe it and its encoding into the sixteen descriptor words (chapter
//   "Descriptors and rings", section "Descriptor layout"); the validation rules of section
//   "Validation" as a reference function; the tile list of a job (unit page of the job manager,
//   "Contract" and "Job start and tile generation"; chapter "Memory formats") with the fetch
//   commands each tile must cause (chapter "Interfaces between units", vtm_fetch_cmd_t).
//   Expected values come from this model only.
// Latency: none (package).
// Handshakes: none.
package tb_jobmgr_pkg;
  import vtm_pkg::*;

  typedef logic [AXI_AW-1:0] addr_t;
  typedef logic [31:0] word_t;
  typedef word_t desc_words_t[DESC_WORDS];

  // ---------------------------------------------------------------------------------------------
  // Memory of the read DMA model and error injection.
  // ---------------------------------------------------------------------------------------------
  word_t mem[addr_t];
  // Descriptor address -> beat index that returns with err (SLVERR) while the entry exists.
  int unsigned desc_err_beat[addr_t];

  function automatic word_t mem_rd(addr_t a);
    addr_t w;
    w = {a[AXI_AW-1:2], 2'b00};
    return mem.exists(w) ? mem[w] : 32'h0;
  endfunction

  function automatic void mem_wr(addr_t a, word_t d);
    mem[{a[AXI_AW-1:2], 2'b00}] = d;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // A job as the tests write it. Fields hold the value written into the descriptor, legal or not;
  // rsvd_* are OR'ed into the reserved (ignored) bits of words 0 - 4 and 8.
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    int unsigned nt;
    int unsigned nr;
    int unsigned modu;
    int unsigned k;
    int unsigned flags;     // [0] irq, [1] write-back, [2] capture, [3] single-step
    int unsigned g;         // written into bits 12:0
    int unsigned v;         // written into bits 19:0
    int unsigned scale;
    int unsigned clip;
    addr_t       h_base;
    addr_t       y_base;
    addr_t       llr_base;
    word_t       h_stride;
    word_t       y_stride;
    word_t       tag;
    word_t       w12;
    word_t       w13;
    word_t       w14;
    word_t       w15;
    word_t       rsvd_w0;   // only bits 3, 7, 15:10, 31:21 are used
    word_t       rsvd_w1;   // bits 31:4
    word_t       rsvd_w2;   // bits 31:13
    word_t       rsvd_w3;   // bits 31:20
    word_t       rsvd_w4;   // bits 31:23
    word_t       rsvd_w8;   // bits 31:24
  } jm_job_t;

  localparam word_t RsvdMaskW0 = 32'hFFE0_FC88;
  localparam word_t RsvdMaskW1 = 32'hFFFF_FFF0;
  localparam word_t RsvdMaskW2 = 32'hFFFF_E000;
  localparam word_t RsvdMaskW3 = 32'hFFF0_0000;
  localparam word_t RsvdMaskW4 = 32'hFF80_0000;
  localparam word_t RsvdMaskW8 = 32'hFF00_0000;

  function automatic desc_words_t jm_encode(jm_job_t j);
    desc_words_t w;
    w[DW_SIZES] = (j.nt & 7) | ((j.nr & 7) << 4) | ((j.modu & 3) << 8) | ((j.k & 32'h1F) << 16)
        | (j.rsvd_w0 & RsvdMaskW0);
    w[DW_FLAGS] = (j.flags & 32'hF) | (j.rsvd_w1 & RsvdMaskW1);
    w[DW_GROUP] = (j.g & 32'h1FFF) | (j.rsvd_w2 & RsvdMaskW2);
    w[DW_COUNT] = (j.v & 32'hF_FFFF) | (j.rsvd_w3 & RsvdMaskW3);
    w[DW_LLR] = (j.scale & 32'hFFFF) | ((j.clip & 32'h7F) << 16) | (j.rsvd_w4 & RsvdMaskW4);
    w[DW_H_BASE] = j.h_base[31:0];
    w[DW_Y_BASE] = j.y_base[31:0];
    w[DW_LLR_BASE] = j.llr_base[31:0];
    w[DW_BASE_HI] = {8'h00, j.llr_base[39:32], j.y_base[39:32], j.h_base[39:32]}
        | (j.rsvd_w8 & RsvdMaskW8);
    w[DW_H_STRIDE] = j.h_stride;
    w[DW_Y_STRIDE] = j.y_stride;
    w[DW_JOB_TAG] = j.tag;
    w[DW_RSVD_APRIORI] = j.w12;
    w[DW_RSVD_PREPROC] = j.w13;
    w[DW_STATUS] = j.w14;
    w[DW_RSVD_15] = j.w15;
    return w;
  endfunction

  function automatic void jm_store(addr_t a, jm_job_t j);
    desc_words_t w;
    w = jm_encode(j);
    for (int unsigned i = 0; i < DESC_WORDS; i++) mem_wr(a + addr_t'(4 * i), w[i]);
  endfunction

  function automatic desc_words_t jm_load(addr_t a);
    desc_words_t w;
    for (int unsigned i = 0; i < DESC_WORDS; i++) w[i] = mem_rd(a + addr_t'(4 * i));
    return w;
  endfunction

  // A legal job of the given shape, every other field random but legal.
  function automatic jm_job_t jm_legal(int unsigned nt, int unsigned nr, int unsigned modu,
                                       int unsigned k, int unsigned g, int unsigned v);
    jm_job_t j;
    j.nt = nt;
    j.nr = nr;
    j.modu = modu;
    j.k = k;
    j.flags = 32'h3 & $urandom;
    j.g = g;
    j.v = v;
    j.scale = $urandom & 32'hFFFF;
    j.clip = 1 + ($urandom % 127);
    j.h_base = {8'($urandom), $urandom} & ~addr_t'(3);
    j.y_base = {8'($urandom), $urandom} & ~addr_t'(3);
    j.llr_base = {8'($urandom), $urandom};
    j.h_stride = ($urandom % 4096) * 4;
    j.y_stride = (($urandom % 2) != 0) ? word_t'(nr * 4) : word_t'(($urandom % 64) * 4);
    j.tag = $urandom;
    j.w12 = 0;
    j.w13 = 0;
    j.w14 = 0;
    j.w15 = 0;
    // Reserved bits of words 0 - 4 and 8 are ignored by the block: set in half of the jobs.
    if (($urandom % 2) != 0) begin
      j.rsvd_w0 = $urandom;
      j.rsvd_w1 = $urandom;
      j.rsvd_w2 = $urandom;
      j.rsvd_w3 = $urandom;
      j.rsvd_w4 = $urandom;
      j.rsvd_w8 = $urandom;
    end else begin
      j.rsvd_w0 = 0;
      j.rsvd_w1 = 0;
      j.rsvd_w2 = 0;
      j.rsvd_w3 = 0;
      j.rsvd_w4 = 0;
      j.rsvd_w8 = 0;
    end
    return j;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Validation (chapter "Descriptors and rings", section "Validation"): ST_OK or ST_BAD_DESC.
  // ---------------------------------------------------------------------------------------------
  function automatic vtm_status_e jm_check(desc_words_t w, int unsigned k_max,
                                           int unsigned mod_max);
    int unsigned nt;
    int unsigned nr;
    int unsigned modu;
    int unsigned k;
    int unsigned g;
    nt = w[DW_SIZES] & 7;
    nr = (w[DW_SIZES] >> 4) & 7;
    modu = (w[DW_SIZES] >> 8) & 3;
    k = (w[DW_SIZES] >> 16) & 32'h1F;
    g = w[DW_GROUP] & 32'h1FFF;
    if (nt < 1 || nt > NT_MAX) return ST_BAD_DESC;
    if (nr < nt || nr > NR_MAX) return ST_BAD_DESC;
    if (modu > mod_max) return ST_BAD_DESC;
    if (k < 1 || k > k_max) return ST_BAD_DESC;
    if (g < 1 || g > G_MAX) return ST_BAD_DESC;
    if ((w[DW_COUNT] & 32'hF_FFFF) == 0) return ST_BAD_DESC;
    if (((w[DW_LLR] >> 16) & 32'h7F) == 0) return ST_BAD_DESC;
    if ((w[DW_H_BASE] & 3) != 0 || (w[DW_Y_BASE] & 3) != 0) return ST_BAD_DESC;
    if ((w[DW_H_STRIDE] & 3) != 0 || (w[DW_Y_STRIDE] & 3) != 0) return ST_BAD_DESC;
    if (w[DW_RSVD_APRIORI] != 0 || w[DW_RSVD_PREPROC] != 0 || w[DW_RSVD_15] != 0) begin
      return ST_BAD_DESC;
    end
    return ST_OK;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Expected tiles of a job and the fetch commands of each.
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    int unsigned    job_id;
    vtm_tile_kind_e kind;
    int unsigned    nvec;
    int unsigned    vec_first;
    addr_t          llr_addr;
    int unsigned    llr_bytes;
    bit             group_last;
    bit             job_last;
    bit             capture;
    int unsigned    elems;
    int unsigned    nt;
    int unsigned    nr;
    int unsigned    modu;
    int unsigned    k;
    int unsigned    scale;
    int unsigned    clip;
    bit             llr_inv;
    addr_t          h_addr;
    addr_t          y_addr;
    word_t          y_stride;
  } jm_tile_t;

  typedef struct {
    addr_t       addr;
    int unsigned nbytes;
    int unsigned elem;
  } jm_fetch_t;

  function automatic int unsigned jm_mbits(int unsigned modu);
    return 2 * (modu + 1);
  endfunction

  // The tiles of a validated job, in dispatch order, appended to q. Addresses modulo 2^40.
  function automatic void jm_tiles(desc_words_t w, bit llr_inv, int unsigned job_id,
                                   ref jm_tile_t q[$]);
    jm_tile_t t;
    int unsigned v;
    int unsigned g;
    int unsigned nt;
    int unsigned nr;
    addr_t h_base;
    addr_t y_base;
    addr_t llr_base;
    int unsigned grp;
    int unsigned in_grp;
    int unsigned n;
    nt = w[DW_SIZES] & 7;
    nr = (w[DW_SIZES] >> 4) & 7;
    g = w[DW_GROUP] & 32'h1FFF;
    v = w[DW_COUNT] & 32'hF_FFFF;
    h_base = {w[DW_BASE_HI][7:0], w[DW_H_BASE]};
    y_base = {w[DW_BASE_HI][15:8], w[DW_Y_BASE]};
    llr_base = {w[DW_BASE_HI][23:16], w[DW_LLR_BASE]};
    t.job_id = job_id;
    t.nt = nt;
    t.nr = nr;
    t.modu = (w[DW_SIZES] >> 8) & 3;
    t.k = (w[DW_SIZES] >> 16) & 32'h1F;
    t.scale = w[DW_LLR] & 32'hFFFF;
    t.clip = (w[DW_LLR] >> 16) & 32'h7F;
    t.llr_inv = llr_inv;
    t.capture = w[DW_FLAGS][2];
    t.llr_bytes = nt * jm_mbits(t.modu);
    t.y_stride = w[DW_Y_STRIDE];
    grp = 0;
    in_grp = 0;
    for (int unsigned first = 0; first < v; first += n) begin
      n = Y_PER_TILE;
      if (n > g - in_grp) n = g - in_grp;
      if (n > v - first) n = v - first;
      t.kind = (in_grp == 0) ? TILE_H : TILE_Y;
      t.nvec = n;
      t.vec_first = first;
      t.llr_addr = llr_base + addr_t'(64'(first) * 64'(t.llr_bytes));
      t.group_last = (in_grp + n == g) || (first + n == v);
      t.job_last = (first + n == v);
      t.elems = (t.kind == TILE_H) ? nr * nt + n * nr : n * nr;
      t.h_addr = h_base + addr_t'(64'(grp) * 64'(w[DW_H_STRIDE]));
      t.y_addr = y_base + addr_t'(64'(first) * 64'(w[DW_Y_STRIDE]));
      q.push_back(t);
      in_grp += n;
      if (in_grp == g) begin
        in_grp = 0;
        grp++;
      end
    end
  endfunction

  // The fetch commands of one tile, in issue order.
  function automatic void jm_fetches(jm_tile_t t, ref jm_fetch_t q[$]);
    jm_fetch_t f;
    if (t.kind == TILE_H) begin
      f.addr   = t.h_addr;
      f.nbytes = t.nr * t.nt * 4;
      f.elem   = 0;
      q.push_back(f);
    end
    if (t.y_stride == word_t'(t.nr * 4)) begin
      f.addr   = t.y_addr;
      f.nbytes = t.nvec * t.nr * 4;
      f.elem   = TB_Y_OFFSET;
      q.push_back(f);
    end else begin
      for (int unsigned j = 0; j < t.nvec; j++) begin
        f.addr   = t.y_addr + addr_t'(64'(j) * 64'(t.y_stride));
        f.nbytes = t.nr * 4;
        f.elem   = TB_Y_OFFSET + j * t.nr;
        q.push_back(f);
      end
    end
  endfunction

  // Number of tiles of a job (for sizing tests).
  function automatic int unsigned jm_tile_count(desc_words_t w);
    jm_tile_t q[$];
    jm_tiles(w, 1'b0, 0, q);
    return q.size();
  endfunction

  // Vectors to retire, handed from the distributor model to the write DMA model.
  typedef struct {
    int unsigned ctx;
    int unsigned nvec;
  } jm_ret_t;
  jm_ret_t ret_q[$];

  function automatic string jm_state_name(vtm_ring_state_e s);
    case (s)
      RING_IDLE: return "IDLE";
      RING_RUNNING: return "RUNNING";
      RING_DRAINING: return "DRAINING";
      RING_ABORTING: return "ABORTING";
      RING_STOPPED: return "STOPPED";
      RING_HALTED: return "HALTED";
      default: return "?";
    endcase
  endfunction

endpackage
