// vtm_probe_pkg: handles of the probe interfaces that the bound probe modules publish at time 0
// (vtm_top_probe, vtm_rep_probe) and the job manager's record entries per engine (vtm_jm_probe).
// A handle stays null when its probe is not bound (the design has no such unit); a test that
// needs it then fails.
package vtm_probe_pkg;
  virtual vtm_top_probe_if top_vif;
  virtual vtm_rep_probe_if rep_vif;
  int unsigned rec_depth;  // REC_DEPTH of vtm_job_mgr; 0 while unknown
endpackage
