// vtm_job: one job: the descriptor's scalars (randomised under the descriptor's legal ranges and
// the configuration's K_MAX and MOD_MAX), the layout choices (stride modes), and, built in
// post_randomize, the payload: one Rayleigh H per group, random bits per layer and y = H x + n
// at the job's SNR, as memory images. Addresses are set by the sequence that places the job.
class vtm_job;
  // Descriptor fields
  rand bit [2:0] nt;
  rand bit [2:0] nr;
  rand bit [1:0] modu;
  rand bit [4:0] k;
  rand bit [12:0] g;
  rand bit [19:0] count;
  rand bit [15:0] scale;
  rand bit [6:0] clip;
  rand bit irq_on_done;
  rand bit status_wb;
  rand bit flag_capture;
  rand bit flag_step;
  rand bit [31:0] tag;
  // Layout: y_mode 0 run (Y_STRIDE = NR*4), 1 gap, 2 overlapping vectors, 3 zero stride;
  // h_mode 0 compact, 1 gap, 2 one H for all groups (H_STRIDE = 0).
  rand bit [1:0] y_mode;
  rand bit [2:0] y_gap;
  rand bit [1:0] h_mode;
  rand bit [2:0] h_gap;
  rand int unsigned snr_db;

  // Limits and requests of the test (0 or -1: free)
  int unsigned k_max_c = 16;
  int unsigned mod_max_c = 3;
  int unsigned count_min_c = 1;
  int unsigned count_max_c = 24;
  int unsigned want_nt = 0;
  int unsigned want_nr = 0;
  int want_modu = -1;
  int unsigned want_k = 0;
  int unsigned want_g = 0;
  int unsigned g_max_c = Y_PER_TILE;  // largest random G (want_g may ask for any legal G)
  int unsigned want_count = 0;
  bit want_compact = 0;
  int want_snr = -1;
  int want_flags = -1;  // {status write-back, interrupt on done}
  int want_y_mode = -1;
  int want_h_mode = -1;
  int want_flags23 = 0;  // {single-step, capture}; -1 random. Capture is ignored (not built)

  constraint c_legal {
    nt inside {[1 : 4]};
    nr inside {[1 : 4]};
    nr >= nt;
    modu <= mod_max_c;
    k inside {[1 : 16]};
    k <= k_max_c;
    g inside {[1 : 4096]};
    clip >= 1;
  }
  constraint c_want {
    (want_nt != 0) -> (nt == want_nt);
    (want_nr != 0) -> (nr == want_nr);
    (want_modu >= 0) -> (modu == want_modu);
    (want_k != 0) -> (k == want_k);
    if (want_g != 0) {g == want_g;} else {g <= g_max_c;}
    if (want_count != 0) {
      count == want_count;
    } else {
      count >= count_min_c;
      count <= count_max_c;
    }
  }
  // Weighted choices apply only where the test asked for nothing.
  constraint c_mix {
    if (want_snr >= 0) {snr_db == want_snr;} else {snr_db inside {[8 : 32]};}
    scale dist {
      16'h0100 := 4,
      [16'h0020 : 16'h0800] := 4,
      16'h0000 := 1,
      16'hFFFF := 1
    };
    clip dist {
      127 := 4,
      [1 : 126] := 5,
      1 := 1
    };
    if (want_flags >= 0) {
      status_wb == want_flags[1];
      irq_on_done == want_flags[0];
    } else {
      irq_on_done dist {
        1 := 3,
        0 := 1
      };
      status_wb dist {
        1 := 4,
        0 := 1
      };
    }
    if (want_flags23 >= 0) {
      flag_step == want_flags23[1];
      flag_capture == want_flags23[0];
    }
    if (want_y_mode >= 0) {
      y_mode == want_y_mode;
    } else
    if (want_compact) {
      y_mode == 0;
    } else {
      y_mode dist {
        0 := 5,
        1 := 3,
        2 := 1,
        3 := 1
      };
    }
    if (want_h_mode >= 0) {
      h_mode == want_h_mode;
    } else
    if (want_compact) {
      h_mode == 0;
    } else {
      h_mode dist {
        0 := 5,
        1 := 3,
        2 := 1
      };
    }
  }

  // Placement (set by the sequence)
  vtm_addr_t h_base;
  vtm_addr_t y_base;
  vtm_addr_t llr_base;
  // Derived layout and payload (post_randomize)
  bit [31:0] h_stride;
  bit [31:0] y_stride;
  bit [31:0] h_img[];  // words from h_base
  bit [31:0] y_img[];  // words from y_base
  bit [7:0] x_bits[];  // transmitted bits, per vector and layer
  bit ber_valid;  // y vectors are independent (no overlap): hard decisions are meaningful
  bit [63:0] seed;
  // Descriptor word overrides for invalid descriptors
  bit [31:0] dw_and[16];
  bit [31:0] dw_or[16];
  string label;

  function new(bit [63:0] seed_i = 1);
    seed = seed_i;
    foreach (dw_and[i]) begin
      dw_and[i] = '1;
      dw_or[i]  = '0;
    end
  endfunction

  function int unsigned m();
    return 2 * (modu + 1);
  endfunction

  function int unsigned groups();
    return (int'(count) + int'(g) - 1) / int'(g);
  endfunction

  function int unsigned llr_bytes();
    return count * nt * m();
  endfunction

  function int unsigned h_span();
    return (groups() - 1) * h_stride + nr * nt * 4;
  endfunction

  function int unsigned y_span();
    return (count - 1) * y_stride + nr * 4;
  endfunction

  function void post_randomize();
    vtm_mimo_gen gen;
    bit [31:0] ytmp[];
    bit [31:0] hcur[];
    int unsigned hw;
    gen = new(seed);
    hw  = nr * nt;
    case (h_mode)
      2'd1: h_stride = 4 * (hw + h_gap + 1);
      2'd2: h_stride = 0;
      default: h_stride = 4 * hw;
    endcase
    case (y_mode)
      2'd1: y_stride = 4 * (nr + y_gap + 1);
      2'd2: y_stride = (nr > 1) ? 4 * (1 + y_gap % (nr - 1)) : 4 * (nr + 1);
      2'd3: y_stride = 0;
      default: y_stride = 4 * nr;
    endcase
    ber_valid = (y_stride >= 4 * nr);
    h_img = new[h_span() / 4];
    foreach (h_img[i]) h_img[i] = gen.rayleigh();
    y_img = new[y_span() / 4];
    foreach (y_img[i]) y_img[i] = gen.rayleigh();
    x_bits = new[count * nt];
    foreach (x_bits[i]) x_bits[i] = gen.rand_bits(modu);
    ytmp = new[nr];
    hcur = new[hw];
    for (int unsigned v = 0; v < count; v++) begin
      for (int unsigned e = 0; e < hw; e++) hcur[e] = h_img[(v/g)*(h_stride/4)+e];
      gen.receive(nr, nt, modu, hcur, 0, x_bits, v * nt, real'(snr_db), ytmp, 0);
      for (int unsigned i = 0; i < nr; i++) y_img[v*(y_stride/4)+i] = ytmp[i];
    end
  endfunction

  // Descriptor words as software writes them (status word ST_PENDING).
  function void desc_words(output bit [31:0] w[16]);
    foreach (w[i]) w[i] = '0;
    w[DW_SIZES] = {11'b0, k, 6'b0, modu, 1'b0, nr, 1'b0, nt};
    w[DW_FLAGS] = {28'b0, flag_step, flag_capture, status_wb, irq_on_done};
    w[DW_GROUP] = {19'b0, g};
    w[DW_COUNT] = {12'b0, count};
    w[DW_LLR] = {9'b0, clip, scale};
    w[DW_H_BASE] = h_base[31:0];
    w[DW_Y_BASE] = y_base[31:0];
    w[DW_LLR_BASE] = llr_base[31:0];
    w[DW_BASE_HI] = {8'b0, llr_base[39:32], y_base[39:32], h_base[39:32]};
    w[DW_H_STRIDE] = h_stride;
    w[DW_Y_STRIDE] = y_stride;
    w[DW_JOB_TAG] = tag;
    w[DW_STATUS] = {28'b0, ST_PENDING};
    foreach (w[i]) w[i] = (w[i] & dw_and[i]) | dw_or[i];
  endfunction

  // Scalars and layout choices of another job (its payload is rebuilt from this job's seed).
  function void copy_scalars(vtm_job t);
    nt = t.nt;
    nr = t.nr;
    modu = t.modu;
    k = t.k;
    g = t.g;
    count = t.count;
    scale = t.scale;
    clip = t.clip;
    irq_on_done = t.irq_on_done;
    status_wb = t.status_wb;
    flag_capture = t.flag_capture;
    flag_step = t.flag_step;
    tag = t.tag;
    y_mode = t.y_mode;
    y_gap = t.y_gap;
    h_mode = t.h_mode;
    h_gap = t.h_gap;
    snr_db = t.snr_db;
  endfunction

  function void clear_overrides();
    foreach (dw_and[i]) begin
      dw_and[i] = '1;
      dw_or[i]  = '0;
    end
  endfunction

  // Make the descriptor break validation rule 1 .. 9 of the chapter "Descriptors and rings"
  // (variant v picks among the ways of breaking it). Returns 0 if the rule cannot fail in this
  // configuration (rule 3 when MOD_MAX is 256-QAM) or does not exist.
  function bit break_rule(int unsigned rule, int unsigned v, int unsigned kmax,
                          int unsigned modmax);
    clear_overrides();
    case (rule)
      1: begin  // NT not 1 .. 4
        dw_and[DW_SIZES][2:0] = 3'b000;
        dw_or[DW_SIZES][2:0]  = (v % 2 == 0) ? 3'd0 : 3'(5 + v % 3);
      end
      2: begin  // NR below NT or above 4
        dw_and[DW_SIZES][6:4] = 3'b000;
        if (v % 2 == 0 && nt > 1) dw_or[DW_SIZES][6:4] = 3'(nt - 1);
        else dw_or[DW_SIZES][6:4] = 3'(5 + v % 3);
      end
      3: begin  // constellation above MOD_MAX
        if (modmax >= 3) return 1'b0;
        dw_and[DW_SIZES][9:8] = 2'b00;
        dw_or[DW_SIZES][9:8]  = 2'(modmax + 1);
      end
      4: begin  // K = 0 or above K_MAX
        dw_and[DW_SIZES][20:16] = 5'b0;
        dw_or[DW_SIZES][20:16]  = (v % 2 == 0) ? 5'd0 : 5'(kmax + 1 + v % (31 - kmax));
      end
      5: begin  // G = 0 or above 4096
        dw_and[DW_GROUP][12:0] = 13'b0;
        dw_or[DW_GROUP][12:0]  = (v % 2 == 0) ? 13'd0 : 13'(4097 + v * 37 % 4095);
      end
      6: dw_and[DW_COUNT][19:0] = 20'b0;  // V = 0
      7: dw_and[DW_LLR][22:16] = 7'b0;  // clip 0
      8: begin  // a base or stride not a multiple of 4
        case (v % 4)
          0: dw_or[DW_H_BASE][1:0] = 2'd2;
          1: dw_or[DW_Y_BASE][0] = 1'b1;
          2: dw_or[DW_H_STRIDE][1] = 1'b1;
          default: dw_or[DW_Y_STRIDE][0] = 1'b1;
        endcase
      end
      9: begin  // reserved word not zero
        case (v % 3)
          0: dw_or[DW_RSVD_APRIORI] = 32'h0000_0001 << (v % 32);
          1: dw_or[DW_RSVD_PREPROC] = 32'h8000_0000;
          default: dw_or[DW_RSVD_15] = 32'h0001_0000;
        endcase
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function string sprint();
    return $sformatf(
        {
          "%0dx%0d %s K=%0d G=%0d V=%0d scale=0x%04h clip=%0d flags=%0d%0d%0d%0d H=0x%010h/%0d ",
          "y=0x%010h/%0d llr=0x%010h tag=0x%08h"
        },
        nr,
        nt,
        modu == 0 ? "QPSK" : modu == 1 ? "16QAM" : modu == 2 ? "64QAM" : "256QAM",
        k,
        g,
        count,
        scale,
        clip,
        flag_step,
        flag_capture,
        status_wb,
        irq_on_done,
        h_base,
        h_stride,
        y_base,
        y_stride,
        llr_base,
        tag
    );
  endfunction
endclass
