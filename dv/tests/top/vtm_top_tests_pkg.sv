// vtm_top_tests_pkg: the top-level tests (one class per file) and the function that creates a
// test by name.
package vtm_top_tests_pkg;
  import vtm_pkg::*;
  import vtm_tb_pkg::*;

  `include "top_e2e_4x4_qam64.svh"
  `include "top_random_jobs.svh"
  `include "top_unaligned.svh"
  `include "top_backpressure.svh"
  `include "top_reset_traffic.svh"
  `include "top_rand_init.svh"
  `include "top_latency.svh"
  `include "top_errors.svh"
  `include "top_throughput.svh"
  `include "top_qr_interval.svh"
  `include "top_abort_lanes.svh"
  `include "top_desc_err_rob_full.svh"
  `include "top_ring_wrr.svh"
  `include "top_ring_drain.svh"
  `include "top_ring_ctrl_race.svh"
  `include "top_replay_random.svh"
  `include "top_replay_store_full.svh"
  `include "top_replay_abort.svh"
  `include "top_replay_rd_err.svh"
  `include "top_dbg_base.svh"
  `include "top_dbg_counters.svh"
  `include "top_dbg_trace.svh"
  `include "top_dbg_capture.svh"
  `include "top_dbg_step.svh"
  `include "top_dbg_pstrb.svh"
  `include "top_dbg_cost.svh"
  `include "top_dbg_cost_g12.svh"
  `include "top_dbg_trace_err.svh"
  `include "top_dbg_step_credit.svh"
  `include "top_bw_base.svh"
  `include "top_bw_share.svh"
  `include "top_bw_drain_abort.svh"
  `include "top_bw_step_err.svh"
  `include "top_cg_compare.svh"
  `include "top_ring_states.svh"
  `include "top_hy_offsets.svh"
  `include "top_replay_g_mid.svh"
  `include "top_irq_mask.svh"
  `include "top_disp_rec_wait.svh"

  function automatic vtm_test_base vtm_test_create(string name, vtm_env env);
    case (name)
      "top_e2e_4x4_qam64": begin
        top_e2e_4x4_qam64 t = new(env);
        return t;
      end
      "top_random_jobs": begin
        top_random_jobs t = new(env);
        return t;
      end
      "top_unaligned": begin
        top_unaligned t = new(env);
        return t;
      end
      "top_backpressure": begin
        top_backpressure t = new(env);
        return t;
      end
      "top_reset_traffic": begin
        top_reset_traffic t = new(env);
        return t;
      end
      "top_rand_init": begin
        top_rand_init t = new(env);
        return t;
      end
      "top_latency": begin
        top_latency t = new(env);
        return t;
      end
      "top_errors": begin
        top_errors t = new(env);
        return t;
      end
      "top_throughput": begin
        top_throughput t = new(env);
        return t;
      end
      "top_qr_interval": begin
        top_qr_interval t = new(env);
        return t;
      end
      "top_abort_lanes": begin
        top_abort_lanes t = new(env);
        return t;
      end
      "top_desc_err_rob_full": begin
        top_desc_err_rob_full t = new(env);
        return t;
      end
      "top_bw_share": begin
        top_bw_share t = new(env);
        return t;
      end
      "top_bw_drain_abort": begin
        top_bw_drain_abort t = new(env);
        return t;
      end
      "top_bw_step_err": begin
        top_bw_step_err t = new(env);
        return t;
      end
      "top_cg_compare": begin
        top_cg_compare t = new(env);
        return t;
      end
      "top_ring_wrr": begin
        top_ring_wrr t = new(env);
        return t;
      end
      "top_ring_drain": begin
        top_ring_drain t = new(env);
        return t;
      end
      "top_ring_ctrl_race": begin
        top_ring_ctrl_race t = new(env);
        return t;
      end
      "top_replay_random": begin
        top_replay_random t = new(env);
        return t;
      end
      "top_replay_store_full": begin
        top_replay_store_full t = new(env);
        return t;
      end
      "top_replay_abort": begin
        top_replay_abort t = new(env);
        return t;
      end
      "top_replay_rd_err": begin
        top_replay_rd_err t = new(env);
        return t;
      end
      "top_dbg_counters": begin
        top_dbg_counters t = new(env);
        return t;
      end
      "top_dbg_trace": begin
        top_dbg_trace t = new(env);
        return t;
      end
      "top_dbg_capture": begin
        top_dbg_capture t = new(env);
        return t;
      end
      "top_dbg_step": begin
        top_dbg_step t = new(env);
        return t;
      end
      "top_dbg_pstrb": begin
        top_dbg_pstrb t = new(env);
        return t;
      end
      "top_dbg_cost": begin
        top_dbg_cost t = new(env);
        return t;
      end
      "top_dbg_cost_g12": begin
        top_dbg_cost_g12 t = new(env);
        return t;
      end
      "top_dbg_trace_err": begin
        top_dbg_trace_err t = new(env);
        return t;
      end
      "top_dbg_step_credit": begin
        top_dbg_step_credit t = new(env);
        return t;
      end
      "top_ring_states": begin
        top_ring_states t = new(env);
        return t;
      end
      "top_hy_offsets": begin
        top_hy_offsets t = new(env);
        return t;
      end
      "top_replay_g_mid": begin
        top_replay_g_mid t = new(env);
        return t;
      end
      "top_irq_mask": begin
        top_irq_mask t = new(env);
        return t;
      end
      "top_disp_rec_wait": begin
        top_disp_rec_wait t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endpackage
