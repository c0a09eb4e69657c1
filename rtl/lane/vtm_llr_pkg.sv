// vtm_llr_pkg: definitions inside the last-level/LLR unit.
// Function: the minimum-PED table in its compact form with its first-fill rule (specification,
//   chapter "Soft-output K-Best detection", section "Last-level and LLR unit"), the survivor
//   list, and the vector information and result that pass between the unit's blocks.
// Latency: none (package).
// Handshakes: none; the interfaces that carry these types are described in the user modules.
package vtm_llr_pkg;

  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;

  // Minimum-PED table. The first path of the last-level expansion (the lowest-PED ZF path, the
  // head of the sorter's hand-over and entry 0 of the survivor list) fills one value of every
  // bit with its own PED before any other path can, so that entry is the same for all bits: the
  // table keeps that path's PED and its bit values once, and per bit q only the other value's
  // entry (filled flag and PED). Entry 2q + v of the specification's table is (1, ml_ped) for
  // v = ml_bit[q] and (filled[q], ped[q]) for the other value. Unused bits have ml_bit = 0.
  typedef struct packed {
    logic [PED_W-1:0]            ml_ped;
    logic [QBITS-1:0]            ml_bit;
    logic [QBITS-1:0]            filled;
    logic [QBITS-1:0][PED_W-1:0] ped;
  } vtm_llr_tab_t;

  // A survivor path as the unit stores it: a decided symbol is odd, so its least significant bit
  // (1) is not stored; the symbols of the layers at and above NT (not decided, 0) are restored
  // from NT at the output.
  typedef struct packed {
    logic [PED_W-1:0]                  ped;
    logic [NT_MAX-1:0][1:0][SYM_W-2:0] sym;  // per layer: [1] imaginary, [0] real part
  } vtm_llr_spath_t;

  // The symbols' least significant bits are not stored (always 1 where a symbol is decided).
  // verilator lint_off UNUSEDSIGNAL
  function automatic vtm_llr_spath_t spath_pack(vtm_path_t p);
    // verilator lint_on UNUSEDSIGNAL
    vtm_llr_spath_t s;
    s.ped = p.ped;
    for (int unsigned i = 0; i < NT_MAX; i++) begin
      s.sym[i][1] = unsigned'(p.sym[i].im[SYM_W-1:1]);
      s.sym[i][0] = unsigned'(p.sym[i].re[SYM_W-1:1]);
    end
    return s;
  endfunction

  // A stored survivor path of a vector with nt layers, back in vtm_path_t form.
  function automatic vtm_path_t spath_unpack(vtm_llr_spath_t s, logic [NT_W-1:0] nt);
    vtm_path_t p;
    p.ped = s.ped;
    for (int unsigned i = 0; i < NT_MAX; i++) begin
      if (i < 32'(nt)) begin
        p.sym[i].im = vtm_sym_t'({s.sym[i][1], 1'b1});
        p.sym[i].re = vtm_sym_t'({s.sym[i][0], 1'b1});
      end else begin
        p.sym[i] = '0;
      end
    end
    return p;
  endfunction

  // Final survivor list: entry e is the e-th path of the last-level expansion (0 = hard
  // decision); entries at and above min(K, E) are zero.
  typedef vtm_path_t [K_LIMIT-1:0] vtm_llr_surv_t;

  // A vector inside the last-level/LLR unit: its number and detection parameters.
  typedef struct packed {
    logic [VID_W-1:0] vid;
    vtm_det_params_t  params;
  } vtm_llr_info_t;

  // A vector's final minimum-PED table, from the relaxed fill to the LLR block, with the entries
  // that the relaxed rule filled (relaxed_fills counts them) and, by position in the vector's
  // (PED, DP id) order, the DPs that filled at least one (dp_used counts them).
  typedef struct packed {
    vtm_llr_info_t          info;
    vtm_llr_tab_t           tab;
    logic [QBITS-1:0]       relax;
    logic [DP_LIST_MAX-1:0] dp_hit;
  } vtm_llr_res_t;

  // The first path's value of each bit, from its flags (vtm_dp_pkg): 0 where it has none.
  function automatic logic [QBITS-1:0] occ_bits(vtm_occ_t occ);
    logic [QBITS-1:0] b;
    for (int unsigned q = 0; q < QBITS; q++) begin
      b[q] = occ[2*q+1];
    end
    return b;
  endfunction

  // The bits of a path's flags whose value differs from the first path's (the only entries of
  // the table that the path can still fill).
  function automatic logic [QBITS-1:0] occ_other(vtm_occ_t occ, logic [QBITS-1:0] ml_bit);
    logic [QBITS-1:0] o;
    for (int unsigned q = 0; q < QBITS; q++) begin
      o[q] = occ[2*q+32'(!ml_bit[q])];
    end
    return o;
  endfunction

endpackage
