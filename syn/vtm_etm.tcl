# Timing model of one synthesized unit for make synth (dv/mk/syn.mk), run by OpenSTA (sta) at
# one corner: the unit's netlist with the corner's libraries, its clock, the worst
# register-to-register setup and hold paths inside it and the number of failing setup
# endpoints (in the report), then a Liberty timing model of its ports (write_timing_model:
# setup and hold of each input against the clock, clock to output, port to port). make synth
# uses the model in place of the unit's netlist at the top, where the netlists of four lanes
# would not fit the machine's memory in one database. Environment:
#   VTM_ETM_LIBS      Liberty files of the corner (standard cells and RAM macros)
#   VTM_ETM_NETLIST   the unit's Yosys netlist; VTM_ETM_CELL its top module
#   VTM_ETM_PERIOD    core clock period in ps, on port clk_i
#   VTM_ETM_CORNER    corner name, written into the model's library name
#   VTM_ETM_LIB_OUT   Liberty file to write; VTM_ETM_REPORT the report
# The last report line, "vtm_etm: complete", is written only when every step was done.
foreach lib $::env(VTM_ETM_LIBS) {
  read_liberty $lib
}
read_verilog $::env(VTM_ETM_NETLIST)
link_design $::env(VTM_ETM_CELL)
create_clock -name core_clk -period $::env(VTM_ETM_PERIOD) [get_ports clk_i]
# Reset nets are not buffered before placement (as in syn/vtm_timing.tcl).
sta::set_recovery_removal_checks_enabled 0

set rpt [open $::env(VTM_ETM_REPORT) w]
proc out { line } {
  upvar rpt rpt
  puts $rpt "vtm_etm: $line"
  puts "vtm_etm: $line"
}
set corner $::env(VTM_ETM_CORNER)
out "cell $::env(VTM_ETM_CELL) corner $corner cells [llength [get_cells -hierarchical *]]"

set regs [all_registers]
foreach check {setup hold} {
  set min_max [expr { $check == "setup" ? "max" : "min" }]
  set pes [find_timing_paths -path_delay $min_max -from $regs -to $regs -group_path_count 1 \
    -sort_by_slack]
  if { [llength $pes] == 0 } {
    error "vtm_etm: no register-to-register $check path"
  }
  set pe [lindex $pes 0]
  out [format "internal %s %s %.1f start %s end %s" $corner $check [get_property $pe slack] \
    [get_full_name [get_property $pe startpoint]] [get_full_name [get_property $pe endpoint]]]
}
set bad [find_timing_paths -path_delay max -from $regs -to $regs -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max 0]
out "violations $corner setup [llength $bad]"

write_timing_model -library_name "$::env(VTM_ETM_CELL)_$corner" \
  -cell_name $::env(VTM_ETM_CELL) $::env(VTM_ETM_LIB_OUT)
out "model $::env(VTM_ETM_LIB_OUT)"
out "complete"
close $rpt
