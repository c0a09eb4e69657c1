// vtm_llr_pkg: definitions inside the last-level/LLR unit.
// Function: the minimum-PED table with its first-fill rule (specification, chapter "Soft-output
//   K-Best detection", section "Last-level and LLR unit"), the survivor list, and the vector
//   information and result that pass between the unit's blocks.
// Latency: none (package).
// Handshakes: none; the interfaces that carry these types are described in the user modules.
package vtm_llr_pkg;

  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;

  // Minimum-PED table: per flag 2q + v (vtm_dp_pkg) the filled bit and the PED.
  typedef struct packed {
    vtm_occ_t                    filled;
    logic [OCC_W-1:0][PED_W-1:0] ped;
  } vtm_llr_tab_t;

  // Final survivor list: entry e is the e-th path of the last-level expansion (0 = hard
  // decision); entries at and above min(K, E) are zero.
  typedef vtm_path_t [K_LIMIT-1:0] vtm_llr_surv_t;

  // A vector inside the last-level/LLR unit: its number and detection parameters.
  typedef struct packed {
    logic [VID_W-1:0] vid;
    vtm_det_params_t  params;
  } vtm_llr_info_t;

  // A vector's final minimum-PED table, from the relaxed fill to the LLR block, with the flags
  // that the relaxed rule filled (relaxed_fills counts them) and, by position in the vector's
  // (PED, DP id) order, the DPs that filled at least one (dp_used counts them).
  typedef struct packed {
    vtm_llr_info_t          info;
    vtm_llr_tab_t           tab;
    vtm_occ_t               relax;
    logic [DP_LIST_MAX-1:0] dp_hit;
  } vtm_llr_res_t;

  // First fill: every flag of occ that is still empty is filled with ped (no comparison).
  function automatic vtm_llr_tab_t tab_fill(vtm_llr_tab_t t, vtm_occ_t occ, logic [PED_W-1:0] ped);
    vtm_llr_tab_t o;
    o = t;
    for (int unsigned f = 0; f < OCC_W; f++) begin
      if (occ[f] && !t.filled[f]) begin
        o.filled[f] = 1'b1;
        o.ped[f]    = ped;
      end
    end
    return o;
  endfunction

endpackage
