// Self-test design of the netlist simulation (make netlist-selftest).
dv/netlist/selftest/vtm_nl_sx_pkg.sv
dv/netlist/selftest/vtm_nl_sx.sv
