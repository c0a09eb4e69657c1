// vtm_top_probe_pkg: the handle of the probe interface of the one vtm_top instance of the
// testbench, set by the bound probe vtm_top_probe at time 0. Tests read internal handshakes
// through it instead of hierarchical references into the design.
package vtm_top_probe_pkg;
  virtual vtm_top_probe_if vif;
endpackage
