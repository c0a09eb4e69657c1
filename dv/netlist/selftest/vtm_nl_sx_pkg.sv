// vtm_nl_sx_pkg: the signed type of the netlist simulation's self-test (make netlist-selftest).
package vtm_nl_sx_pkg;
  typedef logic signed [3:0] vtm_nl_s4_t;
endpackage
