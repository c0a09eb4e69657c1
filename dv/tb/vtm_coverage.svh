// vtm_coverage: cover points of the top-level tests (the test plan's features): job sizes
// (NT x NR, constellation, K and their cross), subcarriers per H, vector counts, alignment of H,
// y and LLR areas within a bus beat and across 4 KB, stride modes, injected errors by kind and
// response, ring states read by software and interrupt events with their enable (an output
// seen high by the interrupt service, or a status bit at a checkpoint of the register driver,
// where the output is checked against status and enable). Written to the coverage data file
// (--coverage-user); read with verilator_coverage.
class vtm_coverage;
  int unsigned c_nt;
  int unsigned c_nr;
  int unsigned c_modu;
  int unsigned c_k;
  int unsigned c_g;
  int unsigned c_count;
  int unsigned c_h_off;
  int unsigned c_y_off;
  int unsigned c_llr_off;
  int unsigned c_h_mode;
  int unsigned c_y_mode;
  bit c_cross4k;
  int unsigned c_err_kind;
  int unsigned c_err_resp;
  int unsigned c_bad_rule;
  int unsigned c_state;
  int unsigned c_ring;
  int unsigned c_irq;
  bit c_irq_en;
  int unsigned c_status;

  covergroup cg_size;
    cp_ntnr: coverpoint (c_nt * 8 + c_nr) {
      bins s1x1 = {9};
      bins s1x2 = {10};
      bins s1x3 = {11};
      bins s1x4 = {12};
      bins s2x2 = {18};
      bins s2x3 = {19};
      bins s2x4 = {20};
      bins s3x3 = {27};
      bins s3x4 = {28};
      bins s4x4 = {36};
    }
    cp_nt: coverpoint c_nt {bins nt[] = {[1 : 4]};}
    cp_mod: coverpoint c_modu {
      bins qpsk = {0}; bins qam16 = {1}; bins qam64 = {2}; bins qam256 = {3};
    }
    cp_k: coverpoint c_k {bins k[] = {[1 : 16]};}
    cp_g: coverpoint c_g {
      bins one_tile[] = {[1 : 4]};
      bins g5_8 = {[5 : 8]};
      bins g9_16 = {[9 : 16]};
      bins g17_64 = {[17 : 64]};
      bins g65_4095 = {[65 : 4095]};
      bins g4096 = {4096};
    }
    cp_count: coverpoint c_count {
      bins one = {1};
      bins tile = {[2 : 4]};
      bins few = {[5 : 32]};
      bins many = {[33 : 4095]};
      bins huge = {[4096 : $]};
    }
    x_size: cross cp_nt, cp_mod, cp_k;
    x_ntnr_mod: cross cp_ntnr, cp_mod;
  endgroup

  covergroup cg_align;
    cp_h_off: coverpoint c_h_off {bins off[] = {[0 : 3]};}
    cp_y_off: coverpoint c_y_off {bins off[] = {[0 : 3]};}
    cp_llr_off: coverpoint c_llr_off {bins off[] = {[0 : 15]};}
    cp_h_mode: coverpoint c_h_mode {bins compact = {0}; bins gap = {1}; bins shared = {2};}
    cp_y_mode: coverpoint c_y_mode {
      bins run = {0}; bins gap = {1}; bins overlap = {2}; bins zero = {3};
    }
    cp_cross4k: coverpoint c_cross4k;
    x_off: cross cp_h_off, cp_y_off;
  endgroup

  // Error kinds: 1 descriptor read, 2 bad descriptor, 3 H read, 4 y read, 5 LLR write,
  // 6 status write.
  covergroup cg_err;
    cp_kind: coverpoint c_err_kind {
      bins desc_rd = {1};
      bins bad_desc = {2};
      bins h_rd = {3};
      bins y_rd = {4};
      bins llr_wr = {5};
      bins status_wr = {6};
    }
    cp_resp: coverpoint c_err_resp {bins slverr = {2}; bins decerr = {3};}
    x_err: cross cp_kind, cp_resp;
  endgroup

  covergroup cg_bad;
    cp_rule: coverpoint c_bad_rule {bins rule[] = {[1 : 9]};}
  endgroup

  covergroup cg_ring;
    cp_state: coverpoint c_state {
      bins idle = {0};
      bins running = {1};
      bins draining = {2};
      bins aborting = {3};
      bins stopped = {4};
      bins halted = {5};
    }
    cp_ring: coverpoint c_ring {bins ring[] = {[0 : 7]};}
    x_ring_state: cross cp_ring, cp_state;
  endgroup

  covergroup cg_status;
    cp_status: coverpoint c_status {
      bins ok = {1}; bins bad_desc = {2}; bins desc_err = {3}; bins rd_err = {4}; bins wr_err = {5};
    }
  endgroup

  covergroup cg_irq;
    cp_irq: coverpoint c_irq {bins done = {0}; bins error = {1};}
    cp_en: coverpoint c_irq_en;
    x_irq: cross cp_irq, cp_en;
  endgroup

  function new();
    cg_size = new();
    cg_align = new();
    cg_err = new();
    cg_bad = new();
    cg_ring = new();
    cg_status = new();
    cg_irq = new();
  endfunction

  function void sample_job(vtm_job j, int unsigned beat_bytes, bit cross4k);
    c_nt = j.nt;
    c_nr = j.nr;
    c_modu = j.modu;
    c_k = j.k;
    c_g = j.g;
    c_count = j.count;
    cg_size.sample();
    c_h_off   = (j.h_base % beat_bytes) / 4;
    c_y_off   = (j.y_base % beat_bytes) / 4;
    c_llr_off = j.llr_base % beat_bytes;
    c_h_mode  = j.h_mode;
    c_y_mode  = j.y_mode;
    c_cross4k = cross4k;
    cg_align.sample();
  endfunction

  function void sample_err(int unsigned kind, int unsigned resp);
    c_err_kind = kind;
    c_err_resp = resp;
    cg_err.sample();
  endfunction

  function void sample_bad(int unsigned rule);
    c_bad_rule = rule;
    cg_bad.sample();
  endfunction

  function void sample_state(int unsigned ring, int unsigned state);
    c_ring  = ring;
    c_state = state;
    cg_ring.sample();
  endfunction

  function void sample_status(int unsigned status);
    c_status = status;
    cg_status.sample();
  endfunction

  function void sample_irq(int unsigned which, bit en);
    c_irq = which;
    c_irq_en = en;
    cg_irq.sample();
  endfunction
endclass
